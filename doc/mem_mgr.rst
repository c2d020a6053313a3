Memory-side manager microarchitecture
=====================================

This document describes ``axl_mem_mgr``, one per AXI4 manager port: downstream ID allocation,
refill bursts and the forwarding of their beats to the banks, write-back bursts, the ordering of a refill after an earlier
write-back of the same line, poison on the manager port, the downstream AxQOS and AxPROT, and
the mapping of downstream errors. Its ports are those of the
architecture specification, section "Unit boundaries", entry "Memory-side manager".

.. contents::
   :local:

Files and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``rtl/mem/axl_mem_pkg.sv``
     - derived sizes, downstream ID layout, response merge (private to the manager)
   * - ``rtl/mem/axl_mem_mgr.sv``
     - top: connects the three modules below
   * - ``rtl/mem/axl_mem_ar.sv``
     - refill arbitration, accept register, wait table, AR register
   * - ``rtl/mem/axl_mem_fill.sv``
     - R handshake, per-ID beat position and response, fill beat register
   * - ``rtl/mem/axl_mem_wb.sv``
     - write-back arbitration, tracking table, AW register, line buffer (a two-port RAM) and W
       streaming, B register, acknowledgements
   * - ``rtl/mem/mem.f``
     - file list (package first; the shared package, ``+incdir+rtl/include`` and the common
       cells come from the top-level list)

Parameters: ``Cfg`` (``axl_pkg::axl_cfg_t``, default ``axl_pkg::CfgGateway``) and ``MemIdx``
(manager port index, 0 or 1, default 0). Common cells used: ``axl_rr_arb``, ``axl_spill_reg``,
``axl_prio_enc``, ``axl_ram_2p`` (the line buffer), ``axl_cg_reg`` (payload registers, below).

Served banks
  ``NumLocal = NumBanks / NumMemPorts`` banks. With one manager port the manager serves every
  bank and local index ``l`` is bank ``l``. With two, manager ``MemIdx`` serves the banks whose
  bit 0 equals ``MemIdx``, and local index ``l`` is bank ``{l, MemIdx}``: local index
  ``l = k[b-1:1]`` of bank ``k``. No division or modulo is applied to a signal; the mapping is
  the wiring at the top level.

.. list-table:: Sizes per configuration
   :header-rows: 1

   * - Quantity
     - Gateway (each of 2)
     - Controller
     - Smoke point
   * - Served banks ``NumLocal`` (banks)
     - 2 (0, 2 or 1, 3)
     - 1 (0)
     - 2 (0, 1)
   * - Beats per line (``MemDataW``)
     - 4 (128)
     - 8 (64)
     - 4 (128)
   * - Refills outstanding (all MSHRs of the served banks)
     - 32
     - 4
     - 16
   * - Write-backs outstanding per bank ``cfg_wb_out = max(NumMshr, NumWb)``
     - 16
     - 4
     - 8
   * - Write-back tracking entries ``TblDepth = min(32, NumLocal * cfg_wb_out)``
     - 32
     - 4
     - 16
   * - Wait table entries ``WaitDepth = min(4, TblDepth)``
     - 4
     - 4
     - 4
   * - Beat slots (position and response per read ID)
     - 32 x 4 bits
     - 4 x 5 bits
     - 16 x 4 bits

Ports for the integrator
------------------------

Bank-side arrays are packed, index 0 at the least significant end, element ``l`` for local
index ``l``; a record array is a packed array of the ``axl_pkg`` record
(``axl_fill_beat_t [NumLocal-1:0] fill_beat_o``).

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock; asynchronous active-low reset
   * - ``csr_i`` (``axl_csr_t``)
     - in
     - register values; only ``wb_qos`` and ``wb_prot`` are used
   * - ``refill_valid_i[NumLocal]``, ``refill_ready_o``, ``refill_i`` (``axl_refill_req_t``)
     - in, out, in
     - refill request of local bank ``l`` (the bank's ``refill_*_o``)
   * - ``fill_beat_valid_o[NumLocal]``, ``fill_beat_o`` (``axl_fill_beat_t``)
     - out, out
     - one refill beat to local bank ``l``, no ready (the bank's ``fill_beat_*_i``; below)
   * - ``wb_valid_i[NumLocal]``, ``wb_ready_o``, ``wb_i`` (``axl_wb_req_t``)
     - in, out, in
     - write-back of local bank ``l`` (the bank's ``wb_*_o``)
   * - ``wb_ack_valid_o[NumLocal]``, ``wb_ack_o`` (``axl_wb_ack_t``)
     - out, out
     - write-back acknowledgement, no ready (the bank's ``wb_ack_*_i``)
   * - ``aw_valid_o``, ``aw_ready_i``, ``aw_o`` (``axl_ax_t``)
     - out, in, out
     - AXI write address
   * - ``w_valid_o``, ``w_ready_i``, ``w_data_o[MemDataW]``, ``w_strb_o[MemDataW/8]``,
       ``w_last_o``, ``w_poison_o[MemDataW/64]``
     - out, in, out
     - AXI write data; ``w_poison_o`` is WUSER (top level ``m_axi_wuser_o``)
   * - ``b_valid_i``, ``b_ready_o``, ``b_i`` (``axl_b_t``)
     - in, out, in
     - AXI write response
   * - ``ar_valid_o``, ``ar_ready_i``, ``ar_o`` (``axl_ax_t``)
     - out, in, out
     - AXI read address
   * - ``r_valid_i``, ``r_ready_o``, ``r_data_i[MemDataW]``, ``r_i`` (``axl_r_meta_t``),
       ``r_poison_i[MemDataW/64]``
     - in, out, in, in, in
     - AXI read data; ``r_i`` carries RID, RRESP, RLAST; ``r_poison_i`` is RUSER (top level
       ``m_axi_ruser_i``)

The top level maps ``axl_ax_t`` fields onto ``m_axi_awid`` ... ``m_axi_awqos`` and
``m_axi_arid`` ... ``m_axi_arqos``; the manager ports carry no AxUSER and no AWATOP (always zero
here). WUSER and RUSER carry poison only (below).

Downstream ID allocation
------------------------

IDs are 6 bits (``MemIdW``). Each is unique while its transaction is outstanding, so fills and
acknowledgements route back by ID with no lookup, and the DRAM controller may reorder freely.

.. list-table::
   :header-rows: 1

   * - Channel
     - ID bits 5:4
     - ID bit 3
     - ID bits 2:0
   * - AR (refill)
     - local bank index ``l``
     - MSHR index bit 3
     - MSHR index bits 2:0
   * - AW (write-back)
     - local bank index ``l``
     - write-back record index bit 3
     - write-back record index bits 2:0

A field narrower in a configuration is zero-extended in place. Uniqueness follows from the bank:
an MSHR issues a new refill only after the fill of the previous one, and a write-back record
(``axl_wbuf``) is reused only after its acknowledgement. Both are checked by assertions.

Refill path
-----------

Arbitration (``axl_mem_ar``)
  An ``axl_rr_arb`` over the served banks' ``refill_valid_i``; the winner is accepted when the
  accept register is empty or empties in this cycle. ``refill_ready_o[l]`` is the grant of ``l``
  and that condition (flops only). One refill per cycle.

Same-line check and accept register
  In the accept cycle the winner's line is compared, in parallel, with every entry of the
  write-back tracking table (below) and with the write-back accepted in the same cycle, which
  counts as earlier. The match vector is registered with the refill in the accept register
  (``{ARID, address of the critical beat, ARQOS, ARPROT}`` and ``TblDepth`` match bits), and its
  bits clear as those write-backs are answered on B. The compare drives the match register and,
  for the bypass below, the AR register's valid input (table flops and the arbiter's winner in). Write-backs accepted after the refill are
  never waited for, so a refill is never held by later traffic. From the accept register a
  refill with no bit left goes to the AR register; one with a bit left moves to the wait table
  when an entry is free, which frees the accept register for the refills behind it.

Accept-register bypass
  A refill accepted while the accept register is empty, no wait-table entry is ready and the AR
  register has room, and whose match vector (less the bits retired in that cycle) is empty, is
  loaded into the AR register at its acceptance edge and not into the accept register. It is
  then the oldest refill allowed to leave (the accept register is empty and no table entry may
  leave), and it passes only refills that still wait for their own lines, as a refill from the
  accept register may. The accept register's payload is loaded on every acceptance (its enable
  does not wait for the compare); its valid is set only when the refill does not bypass.

Wait table
  ``WaitDepth = min(4, TblDepth)`` entries (4 in every shipped configuration), each the accept
  register's content: valid, 6-bit ID, 40-bit address, 4-bit QoS, 3-bit protection and
  ``TblDepth`` match bits (85 bits on Gateway; 340 payload bits and 4 valid flops per manager).
  The refill enters the lowest free entry (``axl_prio_enc``) with its match vector, less the
  bits retired in that cycle; every B clears its bit in every entry. An
  entry whose match vector is empty is ready; an ``axl_rr_arb`` picks one ready entry per cycle
  for the AR register, ahead of the accept register. So a refill that waits for its line's
  write-back waits alone: refills of other lines accepted after it pass it through the accept
  register. Only when all ``WaitDepth`` entries wait does a further waiting refill stay in the
  accept register and hold the refills behind it (in-order issue, always safe). Four
  entries cover four concurrent misses to lines whose write-back is still in flight per manager
  port; ``TblDepth`` entries would never fall back, at four times the flops.

Ordering argument
  - A refill leaves for AR only with an empty match vector, that is after the B of every
    write-back of its line accepted before it or in its accept cycle: the architecture's rule
    that the memory-side manager never lets a refill read of a line overtake an earlier
    write-back of the same line.
  - Refills of different lines need no order among themselves: their IDs are unique, the
    DRAM controller may reorder them anyway, and each bank matches its fill by MSHR index.
    Refills in the wait table and the accept register are of different lines: a bank has at
    most one refill of a line outstanding (one MSHR per line) and a line belongs to one bank,
    so one manager never holds two refills of one line between acceptance and fill
    (``a_one_refill_per_line`` checks it, ``a_wait_line_unique`` inside the table). Taking them
    out of order is therefore allowed.
  - Progress: the table's entries wait only for B of write-backs already accepted, whose AW
    and W are queued and progress without any read (below); a ready entry leaves within
    ``WaitDepth`` AR transfers (round robin), and the accept register, once ready, within
    ``WaitDepth`` AR transfers (the table goes first, but only the accept register fills the table,
    so no entry joins it while the accept register holds a ready refill), so no refill starves.

AR register
  ``axl_spill_reg``: ``ar_valid_o`` and ``ar_o`` come from flops, ``ar_ready_i`` reaches only
  that register. AR: ``id`` as above, ``addr`` = the refill's address with the byte offset within
  the beat cleared (the beat of the critical byte), ``len`` = beats - 1 (3 or 7), ``size`` =
  log2(MemDataW / 8) (4 or 3), ``burst`` = WRAP, ``cache`` = 0011 (normal non-cacheable
  bufferable), ``qos`` = ``refill.qos`` and ``prot`` = ``refill.prot`` (the AxQOS and AxPROT of
  the request that allocated the MSHR, filled in by the bank; zero where the bank does not set
  them), ``lock``, ``user``, ``atop`` zero. A WRAP burst of 4 or 8 beats aligned to the size is
  legal, wraps at the line boundary and never crosses 4 KiB. Latency from the refill handshake
  to ``ar_valid_o``: one cycle through the bypass (unloaded: the AR handshake is at the edge
  after the refill handshake when ``ar_ready_i`` is high), two cycles through the accept
  register, more when a write-back of the line holds it.

Beat forwarding (``axl_mem_fill``)
  ``r_ready_o`` comes from a flop and is high whenever out of reset. AXI4 lets read data of
  different IDs interleave beat by beat, so each (local bank, MSHR) has a slot: a beat position
  and a combined response. The position is set to the critical beat when the refill is accepted
  and advances by one (modulo the beats per line, by the counter's width) on each beat; the
  response starts OKAY and merges each beat's RRESP (DECERR over SLVERR over OKAY; EXOKAY is not
  expected and counts as OKAY). In the R handshake cycle the RID selects the slot (a 32-to-1
  multiplexer on Gateway), and the fill beat register is loaded with the MSHR index, the slot's
  position, the data, the RUSER poison flags and the merged response; ``fill_beat_valid_o[l]``
  is set for the bank ``l`` of RID bits 5:4. The register's payload is shared by the served banks
  (one beat per cycle), with one valid per bank. The manager stores no line and no completion:
  the bank writes each beat into the MSHR's line buffer and queues the completed refill itself
  (``bank.rst``, "MSHR file"). Latency from an R handshake to ``fill_beat_valid_o``: one cycle.
  Throughput: one R beat per cycle; a bank never holds the R channel.

Fill beat interface
-------------------

``fill_beat_valid_o[l]`` and ``fill_beat_o[l]`` (``axl_pkg::axl_fill_beat_t``), from flops, no
ready. The manager forwards each R beat from its R register to the bank named by RID bits 5:4
in the next cycle; the bank must take it. Fields:

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Meaning
   * - ``mshr``
     - ``MshrIdxW`` (4)
     - MSHR entry, RID bits 3:0
   * - ``beat``
     - ``MemBeatW`` (3)
     - position of the beat in the line in ``MemDataW`` units (0 to 3 on a 128-bit port, 0 to 7
       on a 64-bit port): the critical beat for the first beat of the refill, then one up per
       beat, wrapping at the line (WRAP burst order)
   * - ``data``
     - ``MaxMemDataW`` (128)
     - the beat, line bits ``beat * MemDataW`` upward; bits ``127:64`` zero on a 64-bit port
   * - ``poison``
     - ``MaxMemDataW / 64`` (2)
     - RUSER: bit ``i`` set when 64-bit word ``beat * MemDataW / 64 + i`` of the line arrived
       poisoned; bit 1 zero on a 64-bit port
   * - ``resp``
     - 2
     - RRESP of this beat merged with the earlier beats of the same refill (DECERR over SLVERR
       over OKAY; EXOKAY counts as OKAY); on the last beat, the response of the refill
   * - ``last``
     - 1
     - RLAST: the last beat of the refill

Rules: a manager takes at most one R beat per cycle, so a bank sees at most one beat per cycle on
each manager interface that serves it (one in every shipped configuration); a refill's beats
arrive in order, each position once, ``last`` on the beat that completes the line; no beat
arrives for an MSHR that has no refill outstanding. Beats of different MSHRs of one bank may
interleave (AXI4 read interleaving across IDs).

Write-back path (``axl_mem_wb``)
--------------------------------

Acceptance
  An ``axl_rr_arb`` over the served banks' ``wb_valid_i``. The winner is accepted when a
  tracking entry is free, the line buffer has room and the AW register has room (all flops);
  ``wb_ready_o[l]`` is the grant of ``l`` and that condition.

Tracking table
  ``TblDepth`` entries of ``{valid, line, AWID}``: one per write-back the served banks can have
  outstanding (``cfg_wb_out`` per bank: a bank's write-back buffer frees a line's data when the
  manager takes it and keeps only an acknowledgement record until B), at most 32. An accepted
  write-back takes the lowest free entry (``axl_prio_enc``); the B with that AWID frees it (a
  parallel 6-bit compare on all entries). The table holds exactly the write-backs accepted and not
  yet answered on B; it is the table the refill's same-line check compares against. With more
  than 32 write-backs outstanding in the served banks (four banks on one manager port, not a
  shipped configuration), acceptance waits for a free tracking entry.

AW register
  ``axl_spill_reg``. AW: ``id`` as above, ``addr`` = line base, ``len`` = beats - 1, ``size`` =
  log2(MemDataW / 8), ``burst`` = INCR, ``cache`` = 0011, ``qos`` = ``csr_i.wb_qos`` and ``prot``
  = ``csr_i.wb_prot`` (register values ``WB_QOS``, ``WB_PROT``, sampled at acceptance), the rest
  zero. ``aw_valid_o`` one cycle after the write-back handshake.

Line buffer and W
  Two lines of ``{data, strb, poison}`` (584 bits per line), held as the two words of an
  ``axl_ram_2p`` (``FlopMaxBits = 0``: with ``AXL_ASAP7`` on macros, 13 ``fakeregfile_32x46``
  side by side) with a write pointer, a head pointer and a count of lines (0 to 2); the
  buffer has room when the count is below 2, as the flop FIFO it replaces. A line is written
  into the RAM at its acceptance. The head line's word is read in the cycle before the line
  becomes the head (the cycle in which its predecessor sends its last beat to the W register)
  and stays on the RAM's read port while its beats stream (``axl_ram_2p`` holds read data until
  the next read; on the ASAP7 macros that is the behavioural model's assumption, which the
  platform's views leave open: common cells document, ``axl_ram_2p``). A line accepted while
  the buffer is empty, or in the cycle its only line sends its last beat, is the head in the
  next cycle, before the RAM can return it: its first beat is also loaded from ``wb_i`` into
  the first-beat register (``MemDataW + MemDataW / 8 + MemDataW / 64`` bits, 146 on Gateway,
  73 on Controller), which feeds the W register in the
  line's first cycle as the head, and its word is read in that cycle, in time for the second
  beat. The W register's input is therefore the first-beat register or one beat of the RAM's
  read data (a ``Beats``-to-1 multiplexer on the beat counter, then a 2-to-1 multiplexer), and
  the W channel has the cycle timing of the flop buffer before it. No word is read and written
  in one cycle (a read in the cycle of a write is of the head line, which is in the other
  word), so the wrapper's rule for that case is not used (``a_buf_rw_distinct``). The head
  line streams one beat per cycle into the W register (``axl_spill_reg``): data, strobes and poison
  flags of the beat (``w_poison_o[i]`` is ``wb.poison`` of the beat's ``i``-th 64-bit word, word
  ``b * MemDataW / 64 + i`` of the line for beat ``b``, as AMBA 5 Poison signalling carries it
  on WUSER), ``w_last_o`` on the last beat; the head is popped with its last beat and the next line
  follows in the next cycle, so bursts go back to back. W beats follow AW order (both are in
  acceptance order); W never waits for AW acceptance and AW never waits for W, as AXI requires of a
  manager. The first W beat is valid two cycles after the write-back handshake. Write strobes are
  the write-back's line strobes; a beat with no strobe set is sent with zero ``w_strb_o``.

B and acknowledgement
  B is registered (``b_ready_o`` from a flop, high whenever out of reset: acknowledgements are
  never back-pressured). The registered B retires its tracking entry and sets the
  acknowledgement register of the bank named in BID: ``wb_ack_valid_o[l]`` and ``wb_ack_o[l] =
  {wb, resp}`` one cycle later (``wb`` = BID bits 3:0, the bank's record index), SLVERR and
  DECERR passed unchanged (EXOKAY counts as OKAY).

Write round trip and outstanding write-backs
  From the wb handshake: AW valid after one cycle, the first W beat after two, the last after
  five (four beats, 128-bit manager port); the memory answers B after its latency; the manager
  registers B and acknowledges one cycle later. With the 100-cycle memory of the performance
  tests (B 100 cycles after the last W beat) that is about 108 cycles from hand-over to the
  bank's acknowledgement. With every victim dirty each refill brings one write-back, so 0.9 R
  beats per cycle (0.225 lines per cycle per manager port) needs about 0.225 x 108 = 24
  write-backs outstanding per manager port, 12 per bank. The table's 32 entries and the banks'
  16 records each cover it; the write data itself waits only in the bank's data entries until
  the manager takes it and in the two-line buffer until it is on W.

Ordering
--------

- A refill of a line waits for the B of every write-back of that line accepted before it or in
  the same cycle (the accept register and wait table above). This implements "the memory-side
  manager never lets a refill read of a line overtake an earlier write-back of the same line" of the
  architecture specification, section "Ordering and completion".
- Refills and write-backs of different lines are independent: a refill that waits for its
  line's write-back waits in the wait table and lets refills of other lines pass; only with the
  table full does it hold the refills behind it. It never holds a write-back.
- Two write-backs of one line are never outstanding together: the bank's write-back buffer hands
  a line over only after the previous write-back of it was acknowledged. The manager relies on
  it (AXI does not order writes of different IDs) and checks it with an assertion.
- A write-back of a line whose refill is outstanding is not held. The bank does not produce one:
  it orders requests to one line and merges writes into the MSHR.

Queues, backpressure, deadlock
------------------------------

.. list-table::
   :header-rows: 1

   * - Storage
     - Depth
     - Full or stalled behaviour
   * - accept register
     - 1
     - no ``refill_ready_o``
   * - wait table
     - ``WaitDepth``
     - a waiting refill stays in the accept register
   * - AR register (``axl_spill_reg``)
     - 2
     - the accept register and the wait table wait; ``ar_ready_i`` low holds ``ar_o``
   * - fill beat register
     - 1
     - always drained (the banks take every beat)
   * - tracking table
     - ``TblDepth``
     - no ``wb_ready_o``
   * - line buffer (``axl_ram_2p`` and the first-beat register)
     - 2 lines
     - no ``wb_ready_o``
   * - AW register, W register (``axl_spill_reg``)
     - 2 each
     - no ``wb_ready_o`` (AW); the line buffer waits (W)
   * - B register, acknowledgement registers
     - 1 each
     - always drained

No deadlock when the DRAM stalls any channel: R and B never wait for the manager, so a stalled
AR, AW or W channel only stops acceptance on that path. The write path depends on nothing in the
read path. The read path depends on the write path only through the accept register and the
wait table, whose refills wait for B of write-backs already accepted; that write-back's AW and W are
already queued and progress without any read. The banks take every refill beat without a ready, so
the R channel never waits for a bank.

Reset: the accept register's and the wait table's valid and match bits, the AR, AW and W registers'
occupancy, the fill beat valids, the tracking table's valid bits, the line buffer's pointers,
count and first-beat and read flags, the W beat counter, the B
register's valid, ``r_ready_o`` and ``b_ready_o``, the acknowledgement valids and the arbiters'
masks are reset. Slot positions and responses, table lines and IDs and payload registers are
written before they are read and are not reset. ``r_ready_o`` and
``b_ready_o`` are low in reset and rise on the first clock edge after it.

Errors
------

.. list-table::
   :header-rows: 1

   * - Downstream
     - To the bank
   * - RRESP SLVERR or DECERR on a beat of a refill
     - ``fill_beat_o.resp`` SLVERR or DECERR from that beat to the last (DECERR once both
       occurred); the data is whatever arrived
   * - BRESP SLVERR or DECERR
     - ``wb_ack_o.resp`` the same; the bank logs ``AXL_ERR_MEM_WRITE``
   * - RUSER set on a beat (poisoned 64-bit word)
     - ``fill_beat_o.poison`` set for that word; ``resp`` unchanged. The bank keeps the word poisoned
       (architecture specification, "Poison and error containment")

Poison is carried, never created: ``wb.poison`` goes out on WUSER with its beats and RUSER comes
back in ``fill_beat.poison``. A memory that does not store poison ties RUSER low.

The manager creates no error of its own.

Throughput
----------

Refills: one AR per cycle; R at one beat per cycle with every MSHR of the served banks
outstanding, so the 0.9 beats per cycle of the miss-bandwidth target needs about 27 refills in
flight with a 100-cycle memory (architecture specification, section "Throughput arguments").
The manager adds one cycle before AR (two when the accept register is occupied or the AR register
is full) and one after each R beat. Write-backs: one burst of beats
back to back per line; the write bandwidth is bounded by the tracking entries (the banks'
write-back records) over the write round trip, 32 lines per round trip on Gateway.

Measured by test ``gateway/perf_miss_bw_dirty`` seed 1 (part of ``make test``; run alone as
``make COVERAGE=0 <build>/test/gateway/perf_miss_bw_dirty.1.res``; 2026-12-19, the design of
this document): every victim dirty, 100-cycle memory, 0.992 and 0.961 R beats per cycle on
manager ports 0 and 1 (the figure is the smaller, 0.961, against the specification's 0.9),
with as many W beats as R beats on each port (611 and 589 write-backs). The margin depends on
the traffic: earlier runs of the same test gave 0.901 to 0.979. A bank's 16 records cover the
12 write-backs a bank has in flight on average, not every burst of misses to one bank.
``gateway/perf_miss_bw`` (clean victims) gives 0.939, ``gateway/perf_miss_latency`` 115
cycles. Controller 0.272 and smoke point 0.537 with every victim dirty
(``controller/perf_miss_bw_dirty``, ``smoke/perf_miss_bw_dirty``; no target there; the
Controller's four MSHRs bound its refills).

The test runs fill every simulated RAM with ``$urandom`` words at time zero, and those draws
come from the random stream that the stimulus uses afterwards: a RAM added or removed changes
the stimulus of a run at the same seed, and so its figures. Before the line buffer moved onto
the RAM the same three runs gave 0.979, 0.917 and 115 cycles (and ``gateway/perf_hit_under_miss``
0.998 against 0.956 after, both against 0.95). Both binaries run by hand with ``+axl_ram_zero``
(no RAM fill), seed 1, printed identical logs for ``perf_miss_bw_dirty`` (0.955),
``perf_miss_bw`` (0.936) and ``perf_miss_latency`` (115 cycles), and identical figures for
``perf_hit_under_miss`` with and without ``+verilator+rand+reset+2`` (0.960 at seed 1, 0.987 at
seed 3): the design's cycle behaviour did not change; the figures of ``make test`` move with
the stimulus.

Timing
------

Every AXI output (``aw``, ``w``, ``ar`` payloads and valids, ``r_ready_o``, ``b_ready_o``) and
every bank-side output except the readies comes from a flop; the readies are an arbiter grant
ANDed with flops. The widest paths: the refill winner through a 34-bit equality against 32
table lines into the match register; the table's free-entry encoder through acceptance into the
table, the AW register and the accept register's match (the longest path of a generic-gate
synthesis of the Gateway manager: 21 two-input gate levels); the RID input through the decode of
its slot, a 32-to-1 multiplexer of slot positions and the response merge into the fill beat
register and the slot update (an input-to-register path, the only logic behind an AXI input);
the wait table's ready vector through its round-robin arbiter and the 4-to-1 entry select into
the AR register; the bypass: the refill winner through the same 34-bit equality against the 16
table lines and the same-cycle write-back, the retire mask and a 16-input OR into the AR
register's input valid (``axl_spill_reg`` loads its output or skid register with it). The
bypass adds about 4 gate levels (the OR and the AND with flops) and the load-enable fan-out of
the AR payload (about 70 flops, a buffer tree of about 3 levels) to the compare path; the
payload select (wait entry, accept register, winner) depends on flops and the arbiter only.
The line buffer's RAM: its write port (enable, address, the 584-bit word) is loaded from the
write-back arbiter's winner at acceptance, like the first-beat register; its read address is
the next head pointer (from the W register's flop ready and the beat counter); its read data
goes through the beat multiplexer and the first-beat select into the W register. With
``AXL_ASAP7`` the macro's access time (about 220 ps) starts that path and its 50 ps setup ends
the write and read-address paths.

Storage and clock gating
  Line storage: the line buffer only, on ``axl_ram_2p`` (above); no other line-wide register.
  The payload registers with a common load enable are ``axl_cg_reg`` groups (one clock gate
  each, no reset, no enable multiplexer): each tracking entry's ``{line, AWID}`` (loaded at its
  allocation), the accept register's and each wait entry's ``{ARID, address, ARQOS, ARPROT}``,
  the fill beat register's payload, each beat slot's ``{position, response}``, the first-beat
  register, the B register's payload and each acknowledgement payload. Valids, match vectors,
  counters and pointers stay reset flops. The AR, AW and W registers are ``axl_spill_reg``
  common cells, whose payload flops are enable flops.

Synthesis (``make synth-units SYNTH_UNITS=mem_mgr NUM_CORES=2``, Gateway, ``MemIdx`` 0; flow
settings of ``syn/flow.mk`` with ``OPENROAD_CLKGATE`` defined, so that the clock gates are the
platform's ICG cells, and without hierarchical optimization; run on 2026-12-19). The
Controller figures come from the same flow with the Controller line of ``cfg.mk``
(``AXL_CFG = controller`` in a copy of the unit's flow file under the build folder; no make
target names that configuration for a unit). Before is the
manager with the line buffer in an ``axl_fifo`` of flops and plain enable flops; after is the
design described here. Slacks at the slow corner (setup) and the fast corner (hold), before
placement.

.. list-table::
   :header-rows: 1

   * - Figure
     - Gateway before
     - Gateway after
     - Controller before
     - Controller after
   * - cells
     - 21,737
     - 13,229
     - 10,593
     - 4,394
   * - flops
     - 3,645
     - 2,625
     - 2,052
     - 959
   * - clock gates (ICG)
     - 0
     - 74
     - 0
     - 17
   * - macros
     - 0
     - 13 ``fakeregfile_32x46``
     - 0
     - 13 ``fakeregfile_32x46``
   * - standard-cell area (um2)
     - 3,002
     - 2,002
     - 1,502
     - 670
   * - macro area (um2, Liberty)
     - 0
     - 1,071
     - 0
     - 1,071
   * - worst setup slack (ps)
     - +689.1
     - +667.6
     - +872.7
     - +728.8
   * - worst register-to-register setup slack (ps)
     - +1,036.6
     - +989.1
     - +1,417.9
     - +1,169.0
   * - worst hold slack (ps)
     - +38.8
     - +39.0
     - +42.3
     - +36.9

Worst paths after: Gateway, ``wb_valid_i[1]`` through the write-back arbiter, the same-cycle
line compare and the bypass into the AR register (an input path), and from the write-back
arbiter's mask into the AR register by the same compare (register to register); Controller,
the write-back arbiter's input to ``wb_ready_o`` (input to output) and the beat counter through
the next head pointer into the line buffer macro's read address (register to register). No
failing endpoint. Placement and routing have not been run for this unit.

Early restart
-------------

The manager forwards every refill beat to its bank in the cycle after the R handshake
(``fill_beat_*`` above); it stores no line. The bank (``bank.rst``, "MSHR file") writes each
beat into the MSHR's line buffer ``pend_data`` under the bytes of merged writes, queues the
MSHR's index and response with the last beat (a FIFO as deep as the MSHR file), installs the line
of ``pend_data`` with its FILL, and answers the primary read of the MSHR with a CRIT operation as
soon as the words it needs (``req.need_words``, set by the front end's read splitter) have
arrived; the FILL then installs without answering it. For a read of a whole line the needed
words are the whole line, so the CRIT follows the last beat; a read of one beat (or a WRAP
burst inside a beat) is answered from the beat that carries it.

Storage removed (flop counts by arithmetic, Gateway):

- per manager: the assembly RAMs, 2 banks x 4 beats x 16 entries x 130 bits = 16,640 flops,
  and their read registers, 8 x 130 = 1,040; the completion FIFOs, 2 x 16 x 6 bits = 192 flops
  and their pointers (2 x 13); the fill output registers, 2 x (6 + 1); the R register is now
  the fill beat register (140 payload bits either way, one valid more): about 17,910 flops per
  manager, 35,820 for the two;
- per bank: the fill queue's line data, 2 x 526 bits = 1,052 flops, replaced by a queue of
  16 x 6 bits (96 flops and 13 pointer flops);
- added per bank in the MSHR file: ``need``, ``arrived`` and ``poison`` (8 bits each),
  ``rresp`` (2), ``crit_want`` and ``crit_sent`` per entry, 16 x 28 = 448 flops;
- added for ``need_words`` (8 bits) in the request record where it is stored: the crossbar's
  header queues (6 requesters x 4 banks x 2 entries x 8 = 384 flops), its input registers of
  the prefetcher and the maintenance engine and its request registers toward the banks (2 x 8
  + 4 x 8), each bank's request window (4 x 8), wait table (8 x 8) and stage registers S2 to S5
  (4 x 8), and the front ends' request registers (4 x 8): about 384 + 48 + 4 x 128 + 32 = 976
  flops.

Net on Gateway: about 35,820 + 4 x (1,052 - 109 - 448) - 976 = 36,824 flops fewer.

Latency gain, read miss to its first R beat: the CRIT takes S1 in the cycle the last (needed)
beat is in the fill beat register, against three manager cycles, a fill handshake and the fill
queue before, and goes from S1 to S4 when S3 is empty (``bank.rst``, "MSHR file"); the refill
request of a new MSHR is loaded at its allocation edge when no other entry requests, and the
manager passes it to the AR register at its acceptance edge (accept-register bypass, above).
Measured: 115 cycles from the AR handshake to the first R handshake of an unloaded whole-line
read miss on Gateway with the 100-cycle memory, worst and mean over 32 misses (``make
BUILD=... COVERAGE=0 JOBS=3 build/.../test/gateway/perf_miss_latency.1.res``, seed 1),
against the specification's 116; the cycle-by-cycle
count is in ``doc/architecture.rst``, "Read-miss latency". Miss bandwidth with the bypass:
0.939 beats per cycle on the smaller of the two manager ports (``gateway/perf_miss_bw``, seed 1,
same make form, 2026-12-19), against 0.9.

Assertions
----------

Parameter checks: a legal ``Cfg``; ``MemIdx`` below ``NumMemPorts``; banks divided evenly among
the manager ports; local bank, MSHR and write-back indices that fit their ID fields; 4 or 8 beats
per line. Concurrent:

- handshakes: stability of ``refill``, ``wb`` (inputs), ``ar``, ``aw``, ``w`` (outputs);
  ``a_beat_onehot`` (one fill beat per cycle, to one bank);
- ID uniqueness: ``a_id_unique`` in ``axl_mem_fill`` (a refill is accepted only for an MSHR whose
  previous read has had its last beat) and in ``axl_mem_wb`` (no write-back with the AWID of an
  outstanding one); ``a_line_unique`` (no second write-back of an outstanding line);
  ``a_b_matches`` (each B retires exactly one outstanding write-back); ``a_rid_range``,
  ``a_bid_range``, ``a_beat_not_outstanding`` (every RID and BID is one the manager issued);
- burst legality: ``a_ar_burst`` (WRAP, one line, aligned to the beat size), ``a_aw_burst``
  (INCR, one line, line aligned), ``a_wlast`` (WLAST on the last beat of each burst and on no
  other, counted independently at the port), ``a_rlast`` (RLAST exactly on the last beat of each
  read, counted per ID);
- the wait: ``a_go_blocked``, ``a_wait_go_blocked`` (a refill never leaves the accept register
  or the wait table with a pending write-back), ``a_park_clear`` (only a waiting refill enters
  the table), ``a_wait_alloc_busy``, ``a_wait_alloc_onehot``, ``a_ar_one_source``,
  ``a_wait_line_unique`` (no two refills of one line in the table), and in ``axl_mem_mgr``
  ``a_one_refill_per_line`` (no refill accepted for a line that has a refill between acceptance
  and its last beat);
- queues: ``a_buf_count``, ``a_alloc_onehot``,
  ``a_alloc_busy``; the common cells add their own FIFO, spill-register and arbiter checks;
- bank mapping: ``a_refill_bank``, ``a_wb_bank`` (the record's bank field is the served bank of
  that local index), ``a_refill_mshr``, ``a_wb_index``;
- ``a_rresp_exokay``, ``a_bresp_exokay``: the DRAM does not answer EXOKAY;
- ``a_known_*``: valids and readies are never X outside reset.
