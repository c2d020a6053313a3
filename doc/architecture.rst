Axial-L2C architecture
======================

Axial-L2C is a non-blocking, banked, write-back shared L2 system cache of 16 KiB to 1 MiB. It sits
between the requesters' L1 caches, DMA and accelerators (up to four AXI4 subordinate ports) and
the DRAM controller (one or two AXI4 manager ports). It is the point of coherence below the L1s;
L1 coherence is software's, as in the node memory system described in "Overview of the Blue Gene/L
system architecture" (section on the memory system). This document fixes the boundary of every
unit, the records and handshakes between them, the address map, the ordering and error rules,
the hit-latency budget and the throughput argument for each performance target. Each unit's
internals are in its own microarchitecture document.

.. contents::
   :local:

Block diagram
-------------

::

   AXI4 subordinate ports (1..4)                     APB4 (pclk_i domain)
     |        |        |        |                          |
   +----+   +----+   +----+   +----+                 +-----------+
   | FE |   | FE |   | FE |   | FE |  axl_port_fe    | axl_regs  |-- irq_err_o
   +----+   +----+   +----+   +----+                 | (CDC)     |-- irq_maint_o
     |  line requests / responses  |                 +-----------+
     |  axl_req_t / axl_rsp_t      |   +---------+        | csr (axl_csr_t)
   +-------------------------------+---| prefetch|        | maintenance commands
   |  axl_xbar: bank hash, QoS WRR  |---| axl_pf  |   +-----------+
   |  request and response paths    |---------------- | axl_maint |
   +-------------------------------+                  +-----------+
     |        |        |        |
   +------+ +------+ +------+ +------+   axl_bank: pipeline, tag/data arrays with SECDED,
   | bank | | bank | | bank | | bank |   MSHR file, pseudo-LRU with partition masks,
   +------+ +------+ +------+ +------+   write-back buffer, write merge buffer, atomic unit,
     |  refill / fill / write-back |     scrubber
   +---------------+ +---------------+
   | axl_mem_mgr 0 | | axl_mem_mgr 1 |   downstream IDs, write-back before refill ordering
   +---------------+ +---------------+
          |                 |
   AXI4 manager ports (1..2) to the DRAM controller

Configurations
--------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Gateway
     - Controller
     - Smoke point
   * - Capacity (``CacheBytes``)
     - 1 MiB
     - 16 KiB
     - 64 KiB
   * - Banks (``NumBanks``) and ways (``NumWays``)
     - 4 x 16
     - 1 x 4
     - 2 x 8
   * - Sets per bank
     - 256
     - 64
     - 64
   * - Subordinate ports (``NumPorts``) x width (``PortDataW``)
     - 4 x 128
     - 2 x 64
     - 3 x 64
   * - Manager ports (``NumMemPorts``) x width (``MemDataW``)
     - 2 x 128
     - 1 x 64
     - 1 x 128
   * - MSHRs / write-back entries per bank
     - 16 / 8
     - 4 / 2
     - 8 / 4
   * - Prefetch streams / line budget
     - 16 / 64
     - 2 / 8
     - 4 / 16
   * - Partitions
     - 8
     - 2
     - 4
   * - Bank wait table (``wait_depth``: ``NumMshr``, at most 8)
     - 8
     - 4
     - 8
   * - Bank write data store (``wds_depth``: window 4 + S4, S5 + wait table)
     - 14
     - 10
     - 14
   * - Bank write merge buffer (``wmb_depth``: 4 with more than two ports, else 3)
     - 4
     - 3
     - 4
   * - Atomic misses tracked per bank (``amo_miss_depth``: ``NumMshr / 4``, at least 2)
     - 4
     - 2
     - 2
   * - Bank response queue (``RspDepth``: S2 to S5, own entry, ready turnaround)
     - 6
     - 6
     - 6
   * - PMU counters x width, error record queue (register map, ``registers.rst``)
     - 8 x 48, 4
     - 8 x 48, 4
     - 8 x 48, 4

The rows below the partitions are derived in ``axl_bank_pkg`` from the configuration; the bank
document argues each (``bank.rst``, "Wait table", "Atomics", "Write merge buffer", "Queues and
backpressure"). The wait table holds a request that waits for an install, a free MSHR or a free
write-back or merge-buffer entry: one per MSHR covers what one refill round trip can release,
and more only park again. The merge buffer covers the line writes that S3 reserves in S4 and S5
plus the result awaiting its drain, and one more entry for write bursts from more than two
ports. The atomic miss table lets atomic misses to different lines overlap while reads keep most
MSHRs. The response queue follows the pipeline depth. The PMU counters and the error record queue
are the register map's figures on every configuration: a configuration with fewer would have to
change the map (``PMUn`` registers, ``PMU_OVF`` and the queue's behaviour that software relies
on), so none is derived smaller (``known_issues.rst``).

The line is 64 bytes in every configuration; addresses are 40 bits; subordinate and manager IDs
are 6 bits. ``axl_pkg::cfg_legal`` and the top level's elaboration checks reject: ports outside
1 to 4, data widths other than 64 and 128, manager ports other than 1 or 2 or more manager ports
than banks, a capacity that is not a power of two between 16 KiB and 1 MiB, banks other than 1, 2
or 4, ways other than 4, 8 or 16, fewer than 16 sets per bank, MSHRs outside 2 to 16, write-back
entries outside 2 to 8, streams outside 1 to 16, a prefetch budget outside 1 to 64, and partitions
outside 1 to 8 or more partitions than ways.

Clocks and resets
-----------------

``clk_i`` (500 MHz in the reference flow) clocks everything except the APB side of the register
block, which runs on ``pclk_i`` (100 MHz). ``rst_ni`` and ``presetn_i`` are active-low
asynchronous resets, each synchronized inside the block by ``axl_rst_sync`` for deassertion. The
only crossing between the two domains is the register access, carried by two
``axl_cdc_handshake`` cells (request and response); the register file itself is in the
``clk_i`` domain, so that every control and status bit is read and written there. The interrupt
outputs are levels in the ``clk_i`` domain.

Address map and request attributes
----------------------------------

Cacheable memory
  Every address outside the scratchpad window is cacheable memory behind the manager ports.
  Reads allocate on a miss. A write that misses allocates when ``AWCACHE[3]`` (write-allocate) is
  set; otherwise it goes around the cache to memory through the write-back buffer with its byte
  strobes. A full-line write that allocates does so without a refill.

Scratchpad window
  ``SPM_BASE`` (register) gives a window of ``CacheBytes`` bytes, aligned to its size. A line
  offset ``o`` in the window maps, without the bank hash, to bank ``o[b-1:0]``, set
  ``o[b+s-1:b]`` and scratchpad slot ``o[b+s+3:b+s]``, where ``b`` is the bank-select width and
  ``s`` the set-index width. Slot ``k`` is the ``k``-th way (counting from way 0) set in
  ``SPM_WAYS``. An access to a slot at or beyond the number of scratchpad ways gets DECERR and
  changes no state. Scratchpad ways are never allocated by the cache and never evicted.

Bank hash
  The bank of a cacheable line is ``bank[i] = line[i] ^ ^(line[b+31:b] & HASH_MASK[i])`` for each
  bank-select bit ``i``, where ``line`` is the 34-bit line address. The set index is
  ``line[b+s-1:b]``; the tag is every other line-address bit, including ``line[b-1:0]``, so a
  victim's address is rebuilt from tag and set without inverting the hash. The masks may be
  changed only while the cache holds no valid line (after a whole-cache clean-and-invalidate);
  changing them with valid lines is undefined. Reset value: ``HASH_MASK[0] = 0x5555_5555``,
  ``HASH_MASK[1] = 0xAAAA_AAAA``.

AxUSER
  ``AxUSER[2:0]`` is the partition ID; ``AxUSER[4:3]`` the prefetch hint (``axl_pf_hint_e``):
  normal, none (neither trains nor prefetches), aggressive (a new stream starts at maximum
  depth), reserved (treated as normal). A partition ID at or above ``NumParts`` is treated as
  partition 0. A port whose requester cannot drive ``AxUSER`` takes both fields from its register
  ``PORT_USERn`` when that register's ``EN`` is set (register document, "Per-port default
  partition and prefetch hint"); the port's front end selects them at its AW and AR inputs.

AxQOS
  Sets a requester's bandwidth share at each bank of the crossbar: a weighted round gives it
  ``max(1, PORT_WEIGHT) << AxQOS[3:2]`` credits (``xbar.rst``, "QoS and bandwidth share"), and
  within a round the highest AxQOS is served first. A refill carries the AxQOS and AxPROT of the
  request that allocated its MSHR to the manager port; a write-back carries the register values
  ``WB_QOS`` and ``WB_PROT``.

AxCACHE, AxPROT
  ``AWCACHE[3]`` selects write-allocate as above; other AxCACHE and AxPROT bits are carried (AxPROT
  to the refill of a miss) but do not change behaviour: every access is cacheable, since the cache is the point of coherence and
  the only memory behind it is DRAM.

Ordering and completion
-----------------------

- Responses stay in order within an ID and may reorder across IDs, separately for reads and
  writes. Each front end has a 32-entry read reorder buffer and returns R beats of one ID in
  request order.
- A write is complete (B is sent) once every line request of its burst has been acknowledged by
  its bank. A bank acknowledges a write when it is ordered: it has been merged into the line in
  the write merge buffer or data array, into an MSHR's pending write data, or into the
  write-back buffer. Any read that starts after B is seen by the cache after the write and
  returns its data.
- Requests from one front end to one bank arrive in issue order (the crossbar keeps order per
  source and bank). A bank performs requests to the same line in arrival order, including across
  hazard replays and MSHR merges; requests to different lines may complete in any order.
- The memory-side manager never lets a refill read of a line overtake an earlier write-back of
  the same line on the manager port: the read waits for the write's B.
- A hit on a line being evicted, a miss to a line in the write-back buffer and a write merged
  into an MSHR whose fill is arriving are handled in the bank as described in its document.

Exclusive accesses
------------------

The AMBA AXI protocol specification ("Exclusive accesses") requires that an exclusive write pass
only if no other write to its granule was ordered since the reservation, and that at most one of
competing exclusive writes pass. The ordering point of every access to a line is the bank's S3
decision, so the pass/fail decision is made there.

- Reservation granule: the line (64 bytes). An exclusive access whose bytes lie in one line is
  supported; a larger one (128 bytes) is answered OKAY on the read (exclusive not supported) and
  its exclusive write fails (nothing written, OKAY).
- Front end (``axl_fe_excl``): eight slots per port of ``{ID, address, size, length}``. An
  exclusive read takes the slot of its ID (or a free one, or the round-robin victim) and is sent
  to its bank with ``req.excl = 1`` and ``req.excl_slot``. An exclusive write whose ID, address,
  size and length match a slot is sent with ``excl = 1`` and that slot; one that matches no slot
  fails in the front end: it is answered OKAY in its ID's order and sends no write.
  The check consumes the slot, and a slot that an exclusive write was sent with is not given to
  a read of another ID until its bank has acknowledged that write, so no read can set the
  slot's reservation between the check and the write's S3 decision; leaving the front end in
  order is not enough, since a bank orders only requests to one line (``fe.rst``, "Exclusive
  slots").
- Scratchpad: exclusive accesses to the scratchpad window follow the same rules as cacheable
  ones, with SPM_READ in the place of READ and SPM_WRITE in the place of WRITE (same slots, same
  reservation table, keyed by the line address of the window; a scratchpad line always maps to
  the same bank, so every access to it meets the same table). An exclusive scratchpad read
  reserves and is answered EXOKAY; an exclusive scratchpad write passes (performed, EXOKAY) or
  fails (OKAY, memory unchanged) exactly as a cacheable one. A line of the window beyond the
  scratchpad ways answers DECERR and reserves nothing.
- Bank (reservation table at S3): one entry ``{valid, line}`` per ``(port, slot)``. An exclusive
  READ or SPM_READ that commits at S3 (hit, merge or allocation; a scratchpad read at its way)
  sets the entry of ``(src, excl_slot)`` to its line and is answered ``rsp.exokay = 1``. Any
  write that commits at S3 (WRITE, ATOMIC, SPM_WRITE, an exclusive write that passes) clears
  every entry holding its line, from every port and slot. An exclusive WRITE or SPM_WRITE passes
  when the entry ``(src, excl_slot)`` is valid and holds its line: it is performed as a write,
  clears every entry of the line and is acknowledged with ``exokay = 1``; otherwise it writes
  nothing, changes no state and is acknowledged with ``exokay = 0``. A failed exclusive write
  never changes memory, on any path: it is not merged, allocated, pushed or written around. The table is read and written at S3 only (compare in parallel with the tag
  decode), so an operation sees every earlier decision; exclusive operations are ``upd`` for the
  set hazard.
- The front end answers an exclusive read EXOKAY when ``exokay`` is set (OKAY otherwise), and an
  exclusive write EXOKAY when its bank acknowledged ``exokay = 1``, else OKAY.
- No write observation leaves a bank: reservations are cleared inside the bank that orders the
  write.

Poison and error containment
----------------------------

- Poison is kept per 64-bit word (``WordsPerLine`` flags per line) in the data array (a poisoned
  word is stored with a check-bit pattern that decodes as uncorrectable and that no single-bit
  upset turns into a correctable one: see the bank document), in the write merge buffer, in the
  MSHR pending data and in the write-back buffer.
- A read, SPM_READ or atomic answers ``rsp.poison[w]`` for each uncorrectable or poisoned word
  ``w`` of the line; ``rsp.resp`` stays the line's own response (OKAY, or the refill's error).
  The front end answers an R beat SLVERR when ``resp`` is not OKAY or any poisoned word overlaps
  the beat's bytes. An atomic whose operand word is poisoned answers SLVERR and writes nothing.
- The poison rule, one rule on every write path (write hit, write merged into an MSHR and
  installed with its fill, full-line write allocated without a fill, scratchpad write, exclusive
  write that passes, atomic, write-back). A word that is poisoned stays poisoned, and reads of it
  answer SLVERR, until its line is invalidated; the cache's word granularity stays (the line's
  other words are not poisoned and read OKAY):

  - A write of a part of a line leaves every poisoned word of the line poisoned, whatever bytes
    it writes: a write of some bytes of the word, a write of all eight bytes of the word and
    several writes that together cover the word or the line all leave it poisoned. The bytes
    written are stored (and read back, with SLVERR, while the word stays poisoned); the line's
    other words keep their own poison.
  - A full-line write, one line request whose byte strobes cover all 64 bytes of the line
    (``req.full_line``), replaces the line: like an invalidation followed by a new line, it ends
    the poison of every word of the line. It is the one write that clears poison, and the way
    software repairs a line that it cannot invalidate (a scratchpad line). Only the strobes of
    that one request count: two writes that cover the line between them are two partial writes.
  - The rule is judged per write request, the same way on the hit path and at an MSHR install:
    the words that a refill brings poisoned are installed poisoned unless a full-line write was
    merged into the MSHR (an MSHR allocated by a full-line write needs no refill and installs no
    poison); writes merged with partial strobes, whatever bytes they cover together, leave them
    poisoned.
  - An atomic writes only its operand word: with that word poisoned it answers SLVERR and writes
    nothing; otherwise it is performed and the line's poison is unchanged.
  - Invalidation (INVAL, CLEAN_INVAL) drops the line with its poison. An eviction writes a dirty
    line back with its poison (below), so the poison comes back with the next refill; a clean
    line is evicted without write-back and memory keeps its own poison of the line.
  - A write that goes around the cache (a non-allocating write miss) and the pending bytes of a
    failed refill are sent to memory with their strobes and no poison flag; the poison of the
    words they write in part or whole is then memory's: a memory that stores poison as AMBA 5
    Poison signalling describes, such as the test bench's DRAM model, clears a 64-bit granule's
    poison when a write without poison writes all its bytes (``known_issues.rst``).
- A dirty line with poisoned words is written back with ``wb.poison`` set for those words; the
  memory-side manager drives ``m_axi_wuser_o`` (one bit per 64 bits of each W beat, as AMBA 5
  Poison signalling) and takes ``m_axi_ruser_i`` on refills into ``fill.poison``; a refilled line
  keeps those words poisoned. A memory that does not store poison ties ``m_axi_ruser_i`` low and
  loses the indication (integration guide).

Waiting requests
----------------

A request that cannot complete at S3 for want of an event (an install of an MSHR, a free MSHR,
a free write-back entry, a free merge-buffer entry, a target slot) no longer holds the request
window: it is parked in the bank's wait table and leaves the window, and requests to other lines
keep passing S3. Order per line is kept: a request whose line has a parked request parks behind
it, and parked requests of one line are replayed oldest first. A parked request is replayed (ahead
of new requests at S1, after FILL, TGT and MRSP) when its event has happened. When the wait table
is full the bank falls back to holding the window, which is always safe. The bank document gives
the table's size, the wake-up rule and the deadlock argument.

Maintenance barrier and way-mask commands
-----------------------------------------

- ``AXL_OP_SYNC`` (bank request): answered once every write-back that the bank accepted before it
  has been acknowledged by memory. ``AXL_MNT_SYNC`` sends one to every bank and completes when all
  have answered. Every command with line requests ends with that barrier: range, set and way,
  way-mask, partition and whole-cache commands.
- A clean or clean-and-invalidate by address is answered only after every write-back of its line
  that the bank accepted before it has been acknowledged by memory (the write's B): whether the
  line is absent (its newest data is in the write-back buffer), present and clean (an older
  clean or a write-back pushed it and it is not yet acknowledged) or present and dirty (it
  pushes the line itself and is answered after that write-back, which memory receives after
  the older ones of the line). A request by set and way names no line before its S3 decision;
  the barrier that ends its command covers the write-backs in flight.
- ``AXL_MNT_BY_WAYS``: every set of every bank, the ways of ``way_mask``. A change of the
  scratchpad split is drained by hardware: the register block issues a clean-and-invalidate by
  way mask of the ways that move, beside live traffic, and raises the drain-done interrupt.
- Every completed command reports ``axl_mnt_status_t``: OKAY, or the first error a bank reported
  for it (a write-back answered SLVERR or DECERR).
- Range commands: a range of at most the cache's line count (``CacheBytes / 64``) is walked by
  line, one request per line of the range, cached or not. A larger range is walked by set and way
  with a range filter: one request per (bank, set, way) of the cache, as a whole-cache command,
  each with ``req.range_match`` set, and the bank acts only on a valid line whose line address
  (rebuilt at S3 from the corrected tag and the set) lies in ``[line_lo, line_hi]``. The range is
  held by the engine, not carried by the requests: the engine drives ``mnt_range_o``
  (``axl_mnt_range_t``, from flops) to every bank's ``mnt_range_i``, the bank registers it (one
  cycle) and its S3 decision reads the copy for a request with ``range_match``. The engine loads
  ``mnt_range_o`` only when it starts a filtered walk, and at that time no request with
  ``range_match`` is outstanding (the line requests of a walk are all answered before its
  barrier SYNCs, and the next command starts after those), so every filtered request, parked
  and replayed ones included, is decided under its own command's range. A filtered step is
  encoded as a whole-cache step (``setway = 1``, ``bank_valid = 1``, ``bank``, ``way``, set index
  in ``addr``, ``part_match = 0``) with ``range_match = 1``; every other request has
  ``range_match = 0``. Ordering against live traffic is that of a whole-cache walk: a line is
  covered when the walk visits its (bank, set, way), a line that left the cache before the visit
  has its write-back covered by the barrier, and a line allocated into a (set, way) after the
  visit is not covered (maintenance document, "Large ranges").

Performance events and error injection
--------------------------------------

- Each bank drives ``pmu_evt_o`` (``axl_pmu_evt_t``) every cycle; the prefetcher drives
  ``pmu_pf_issued_o``. The register block counts them in its core-domain performance counters.
- The register block drives ``inj_o`` (``axl_inj_t``) to every bank; the addressed bank flips the
  named codeword bits on its next data (or tag) array write that a later read or scrub finds (a
  tag write that leaves the way valid; a data install or merge-buffer drain that no newer write
  of the line replaces first), or on the next such write of the named set and way, and pulses
  ``inj_done_o``.

Error responses
---------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Response
     - Cache state
   * - Read (cacheable or scratchpad) of a line with an uncorrectable data error, or of a line
       with poisoned words (poison is kept per 64-bit word)
     - SLVERR on each R beat whose bytes overlap an uncorrectable or poisoned word; OKAY on the
       line's other beats
     - each such word marked poisoned until the line is invalidated or replaced by a full-line
       write; error logged
   * - Refill answered SLVERR or DECERR downstream
     - the same response to every target of the MSHR, except a primary read already answered
       from its beats before the failing beat (OKAY, memory's data)
     - line not installed
   * - Scratchpad slot beyond the scratchpad ways (decoded per line: a burst may cross slots
       that are smaller than 4 KiB)
     - DECERR on the R beats of that line; DECERR on B (the burst's other lines are written)
     - unchanged for that line
   * - FIXED or reserved burst type; WRAP with a length other than 2, 4, 8 or 16 or an address not
       aligned to the size; AxSIZE wider than the port; a burst crossing a 4 KiB boundary
     - SLVERR for every beat (R) or once (B); write data is consumed and dropped
     - unchanged
   * - Atomic larger than 8 bytes (Store, Load, Swap) or 16 bytes outbound (Compare; a 32-byte
       Compare among them), not a single beat (except a 16-byte Compare in two beats of a
       64-bit port), misaligned, with AWLOCK set, or to the scratchpad window
     - SLVERR
     - unchanged
   * - Write burst with a faulty WLAST (WLAST on a beat other than the (AWLEN+1)-th, or missing
       on that beat); the beat count always comes from AWLEN
     - SLVERR once (B), in its ID's order; the burst ends on its (AWLEN+1)-th beat and the next
       beat starts the next burst (a wrong beat count is outside the protocol and misaligns the
       port's later bursts)
     - nothing written from the faulty beat on; a burst whose fault is seen before its first
       line request writes nothing; lines of the burst issued before it stay written
   * - Exclusive access with a size or alignment that the AXI rules forbid
     - OKAY for a read; OKAY without the write for a write (the exclusive fails)
     - unchanged
   * - Exclusive write that fails (cacheable or scratchpad): no exclusive slot of its ID,
       address, size and length in the front end (a lone exclusive write, or a second one
       without a new exclusive read), or no valid reservation of its line in the bank
     - OKAY (not EXOKAY), in its ID's order
     - unchanged: nothing written, no reservation cleared
   * - Write to a line with poisoned words, other than a full-line write (a write of a whole
       poisoned word, or several writes that together cover the word or the line, included);
       exclusive write that passes; atomic whose operand word is not poisoned
     - OKAY (EXOKAY for the exclusive write; the atomic's R data as for any atomic)
     - bytes written; every poisoned word stays poisoned
   * - Full-line write (one line request with all 64 byte strobes set) to a line with poisoned
       words, cacheable or scratchpad
     - OKAY
     - the line replaced; no word poisoned
   * - Atomic whose operand word is uncorrectable or poisoned
     - SLVERR (on B, and on R for an atomic that returns data)
     - unchanged: nothing written
   * - Dirty victim with an uncorrectable error during eviction
     - none (no requester)
     - written back as read; error logged, error interrupt
   * - Write-back answered SLVERR or DECERR downstream
     - none (no requester)
     - error logged, error interrupt

Unit boundaries
---------------

Every record is a packed struct of ``axl_pkg``; every interface is valid/ready unless stated
otherwise, with the handshake rule of the common cells (a valid that is not accepted stays high
with a stable payload; valid does not depend on ready).

Top level ``axl_l2c``
  Integer parameters ``NumPorts``, ``PortDataW``, ``NumMemPorts``, ``MemDataW``, ``CacheBytes``,
  ``NumBanks``, ``NumWays``, ``NumMshr``, ``NumWb``, ``NumStreams``, ``PfBudget``, ``NumParts``
  (defaults: Gateway), built into ``Cfg`` by ``axl_pkg::cfg_build``. Ports: ``clk_i``, ``rst_ni``;
  subordinate port ``p`` as AMBA signals with the prefix ``s_axi_`` packed over ports
  (``s_axi_awvalid_i[p]``, ``s_axi_awid_i[p][5:0]``, ... ``s_axi_awatop_i``, ``s_axi_awuser_i``,
  ``s_axi_wdata_i[p][PortDataW-1:0]``, ``s_axi_rdata_o``, ...); manager port ``m`` with the prefix
  ``m_axi_``; APB4 as ``pclk_i``, ``presetn_i``, ``psel_i``, ``penable_i``, ``pwrite_i``,
  ``paddr_i[11:0]``, ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``, ``prdata_o``,
  ``pready_o``, ``pslverr_o``; ``irq_err_o``, ``irq_maint_o``. See the integration guide.

Port front end ``axl_port_fe`` (one per subordinate port, parameter ``PortIdx``)
  AXI side: ``aw_valid_i``, ``aw_ready_o``, ``aw_i`` (``axl_ax_t``); ``w_valid_i``,
  ``w_ready_o``, ``w_data_i``, ``w_strb_i``, ``w_last_i``; ``b_valid_o``, ``b_ready_i``, ``b_o``
  (``axl_b_t``); ``ar_valid_i``, ``ar_ready_o``, ``ar_i``; ``r_valid_o``, ``r_ready_i``,
  ``r_data_o``, ``r_o`` (``axl_r_meta_t``). Cache side: ``req_valid_o``, ``req_ready_i``,
  ``req_o`` (``axl_req_t``, ``src`` = ``PortIdx``); ``rsp_valid_i``, ``rsp_ready_o``, ``rsp_i``
  (``axl_rsp_t``). Configuration ``csr_i`` (``axl_csr_t``: scratchpad base and ways). The front
  end accepts 32 reads of any length and 16 writes (plus its AW queue) outstanding, independent
  of the reorder buffer's 32 line slots, which it fills as they free. It reserves a reorder slot
  before it issues a read line request and a write slot before a write line request, so it
  always accepts responses; it still drives ``rsp_ready_o`` and may lower it for one cycle at a
  time when two internal writers of the reorder buffer collide. Every request carries
  ``prot`` (AxPROT) and ``amo_be``; a read line request carries ``need_words``, the 64-bit words
  of the line that its burst segment reads (a WRAP burst inside the line: its whole container),
  by which the bank answers a miss from the refill's critical beats. Requesters that leave
  ``need_words`` zero (prefetcher, maintenance engine) are treated as needing the whole line.

Request crossbar ``axl_xbar``
  ``NumReq = NumPorts + 2`` requesters: ports ``0 .. NumPorts-1``, the prefetcher at index
  ``NumPorts``, the maintenance engine at ``NumPorts+1``. Requester side: ``req_valid_i[r]``,
  ``req_ready_o[r]``, ``req_i[r]``; ``rsp_valid_o[r]``, ``rsp_ready_i[r]``, ``rsp_o[r]``. Bank
  side: ``bank_req_valid_o[k]``, ``bank_req_ready_i[k]``, ``bank_req_o[k]``;
  ``bank_rsp_valid_i[k]``, ``bank_rsp_ready_o[k]``, ``bank_rsp_i[k]``. Configuration:
  ``csr_i.hash_mask``, ``csr_i.port_weight``. The bank is ``req.bank`` when ``req.bank_valid`` is
  set, else the hash of ``req.addr``. A port front end sets ``bank_valid`` on every request, with
  the bank hash computed before its request register; the prefetcher's and the maintenance
  engine's requests pass an input register of the crossbar that stores their bank, one cycle more
  for them. Each requester has a header buffer shared by its banks (16 entries for a Gateway
  port, ``4 x NumBanks``), an order queue of entry indices per bank and, for a port, a data
  slot per bank: requests waiting for a busy bank do not block the requester's requests to
  other banks until every entry of its buffer holds one. Write data, strobes and the atomic
  compare value are stored only for WRITE, ATOMIC and SPM_WRITE; a request whose bank has
  nothing waiting passes to the arbiter in the cycle it arrives, so the buffer adds no
  latency. Per bank an ``axl_qos_wrr_arb`` chooses among the requesters' heads: credits per round ``max(1, weight) << qos[3:2]`` (prefetcher
  and maintenance weight 1), highest ``qos`` first within a round, and a starvation bound of
  ``2 (NumReq - 1) x 120 + NumReq`` transfers of the bank. Responses are routed by ``rsp.src``
  through a round-robin arbiter per requester, registered (one cycle). The winner of a bank is
  registered toward the bank (one cycle).

Bank ``axl_bank`` (one per bank, parameter ``BankIdx``)
  Request side: ``req_valid_i``, ``req_ready_o``, ``req_i``; ``rsp_valid_o``, ``rsp_ready_i``,
  ``rsp_o``. Memory side: ``refill_valid_o``, ``refill_ready_i``, ``refill_o``
  (``axl_refill_req_t``); ``fill_beat_valid_i``, ``fill_beat_i`` (``axl_fill_beat_t``, no
  ready: one refill beat per cycle at most, always taken);
  ``wb_valid_o``, ``wb_ready_i``, ``wb_o`` (``axl_wb_req_t``); ``wb_ack_valid_i``, ``wb_ack_i``
  (``axl_wb_ack_t``, always accepted). Prefetcher: ``pf_evt_valid_o``, ``pf_evt_o``
  (``axl_pf_event_t``, no backpressure: events may be dropped by the prefetcher);
  ``mshr_free_o`` (free MSHR count). Exclusive snoop: ``wr_obs_valid_o``, ``wr_obs_line_o``.
  Errors: ``err_valid_o``, ``err_o`` (``axl_err_rec_t``). Configuration ``csr_i`` (partition way
  masks, scratchpad ways, scrub control). Maintenance range ``mnt_range_i``
  (``axl_mnt_range_t``) from the maintenance engine, read for requests with ``range_match``. Status ``idle_o`` (no request, MSHR, write-back or
  merge-buffer entry in flight). Inside: the five-stage pipeline, tag and data arrays, MSHR file
  (``axl_mshr``), replacement (``axl_repl``), write-back buffer (``axl_wbuf``), write merge
  buffer, atomic unit (``axl_amo``), scrubber.

Memory-side manager ``axl_mem_mgr`` (one per manager port, parameter ``MemIdx``)
  Serves the banks ``k`` with ``k mod NumMemPorts = MemIdx`` (bank bit 0 when there are two
  manager ports): ``NumBanks / NumMemPorts`` bank interfaces, each the mirror of the bank's memory
  side. AXI manager side: ``aw_*``, ``w_*``, ``b_*``, ``ar_*``, ``r_*`` as in the front end, with
  ``axl_ax_t`` and ``MemDataW`` data. Downstream read IDs are ``{local bank index, MSHR index}``
  and write IDs ``{local bank index, write-back record index}``: each is unique while
  outstanding, so fills and acknowledgements route back without a lookup and the DRAM controller
  may reorder freely. A refill is a WRAP burst of one line starting at the critical beat, with
  ARQOS and ARPROT of the refill request. Each R beat is forwarded to its bank in the cycle after
  it arrives (``fill_beat_valid_o[l]``, ``fill_beat_o[l]``: MSHR index, beat position in the
  line, data, RUSER poison flags, response merged over the refill's beats so far, RLAST),
  without a ready and without storing the line; the bank writes the beat into the MSHR's line
  buffer. A refill that must wait for an earlier write-back of its line waits in a wait table of
  four entries without holding other refills. A write-back is an INCR burst with
  ``wb.poison`` on WUSER and AWQOS/AWPROT from ``csr_i.wb_qos``/``csr_i.wb_prot``
  (configuration input ``csr_i``).

Stream prefetcher ``axl_pf``
  ``evt_valid_i[k]``, ``evt_i[k]`` from every bank; ``mshr_free_i[k]``; requester ``NumPorts`` of
  the crossbar (``req_*``, ``rsp_*``: every prefetch request is answered once done).
  ``csr_i.pf_enable``.

List prefetcher ``axl_lpf`` (next release; not yet connected at the top level)
  ``NumEngines`` list engines (default one per subordinate port) that record the demand misses
  of a bound port, partition and page window into a list in memory (DRAM or the scratchpad
  window) and replay it as prefetches on a later pass. Configuration, command and status per
  engine (``axl_lpf_pkg``); bank events ``axl_lpf_event_t`` (the stream prefetcher's event with
  the requester and a write flag); ``mshr_free_i[k]``; a crossbar requester of its own
  (``AXL_SRC_LPF``, index ``NumPorts+2``, with write data for its full-line list writes).
  Selected per access by the list hint ``AxUSER[4:3] = 2'b11``. Specification: ``lpf.rst``,
  including what the crossbar, the banks, the register block and the top level must change.

Maintenance engine ``axl_maint``
  ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i`` (``axl_mnt_cmd_t``) from the register block;
  requester ``NumPorts+1`` of the crossbar; ``done_o`` pulse per completed command, ``busy_o``;
  ``mnt_range_o`` (``axl_mnt_range_t``, from flops) to every bank's ``mnt_range_i``.

Register block ``axl_regs``
  APB4 ports and ``pclk_i``/``presetn_i``; ``clk_i``/``rst_ni``; ``csr_o`` (``axl_csr_t``);
  ``err_valid_i[k]``, ``err_i[k]``; maintenance ``mnt_cmd_*``, ``mnt_done_i``, ``mnt_busy_i``;
  bank ``idle_i[k]`` for the scratchpad drain; ``irq_err_o``, ``irq_maint_o``.

Hit-latency budget
------------------

Gateway, unloaded, counted in ``clk_i`` edges after the AR handshake (edge 0). Cycle ``n`` is
the period that ends at edge ``n``; a register "at edge ``n``" is loaded there. The specification
allows 9 cycles to the first R beat; the project's goal is 7.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - 0
     - front end
     - the AR passes the empty AR queue into a split context; checks, first line request, reorder
       slot, bank hash of the line; request register (with the bank index) at edge 0, the AR
       handshake edge
   * - 1
     - crossbar
     - per-bank arbitration on the registered bank index, request register at the bank
   * - 2
     - bank S1
     - arbitration among fill, replay, write-back, scrub and new request; tag RAM read issued
   * - 3
     - bank S2
     - tag RAM data out (registered)
   * - 4
     - bank S3
     - tag SECDED check (one 2 ns stage for a 26-bit decode) and 16-way compare; hit way
       registered
   * - 5
     - bank S4
     - data RAM read of the hit way (576 bits: a line with its check bits)
   * - 6
     - bank S5
     - data SECDED check and correction of eight 64-bit words; response register
   * - 7
     - crossbar
     - response routing to the port, register
   * - 8
     - front end
     - reorder-buffer bypass of the line's first beat through the R FIFO's fall-through: R valid
       during cycle 8 (after edge 7), first R handshake at edge 8 with RREADY high

From the AR handshake to R valid: 7 cycles; to the first R handshake: 8. The front end adds no
cycle of its own (``fe.rst``, "Timing per stage"); each unit owns its cycles and may not add
one. A unit that cannot meet its stage at 500 MHz reports it rather than borrowing a
neighbour's cycle.

Read-miss latency
~~~~~~~~~~~~~~~~~

Gateway, unloaded, a line read (four 128-bit port beats, ``need_words`` all ones) to a line that
misses, with the 100-cycle memory model of ``gateway/perf_miss_latency`` (the DRAM model presents
the first R beat 100 cycles after its AR handshake, then one beat per cycle). Counted as above.
The project's target is the memory latency plus 16 cycles, 116 here (the specification states
none; ``test_plan.rst``, "Performance tests", gives the target and its reason).

.. list-table::
   :header-rows: 1

   * - Edge or cycle
     - Unit
     - Work
   * - 0 to 5
     - front end, crossbar, bank S1 to S4
     - as for a hit; S3 decides the allocation, S4 allocates the MSHR and, with no other refill
       request pending, loads the refill output register at edge 5
   * - 6
     - memory-side manager
     - refill handshake; same-line check against the write-back table; with the accept register
       empty and no write-back of the line, the refill enters the AR register at edge 6
       (accept-register bypass)
   * - 7
     - memory-side manager
     - AR valid during cycle 7, AR handshake at edge 7
   * - 107 to 110
     - memory
     - R handshakes of the four beats at edges 107 to 110 (critical beat first)
   * - 107 to 110
     - memory-side manager
     - each beat into the fill beat register at its R handshake edge
   * - 108 to 111
     - bank MSHR
     - each beat written into the line buffer at the next edge (the last at edge 111)
   * - 111
     - bank S1
     - CRIT issued in the cycle the last needed beat is in the fill beat register (decided from
       that beat and the MSHR flops); S3 is empty, so it enters S4 at edge 111
   * - 112 to 113
     - bank S4, S5
     - CRIT reads the line buffer at S4; response register at edge 113
   * - 114 to 115
     - crossbar, front end
     - response register (edge 114); first R handshake at edge 115

Measured: 115 cycles worst and mean over 32 misses (``make BUILD=... COVERAGE=0 JOBS=3
build/.../test/gateway/perf_miss_latency.1.res``, seed 1), against 116: the target is met with
one cycle to spare. The rows are counted from the RTL; the total is the measured figure.
Three features take cycles out of the miss: the CRIT request is decided from the incoming fill
beat (one cycle), a CRIT issued while S3 is empty goes from S1 to S4 (two cycles,
``bank.rst``, "Pipeline"), and the manager's accept register is bypassed when it is empty and
the line has no write-back outstanding (one cycle, ``mem_mgr.rst``, "Refill path"). Their timing is argued in ``bank.rst``, "Timing", and ``mem_mgr.rst``, "Timing";
none of the three paths has been synthesized. Writing the R input into the MSHR without the
manager's fill beat register was not built: it would run from a top-level input through the
RID decode, the beat-slot multiplexer and the byte enables of 16 line buffers, and a CRIT
decided from it would add the S1 priority chain and the S4 register select to that input path.
A read of one 128-bit beat (``need_words`` of one beat) is answered from the refill's first
(critical) beat, so by the same count three cycles earlier (112); no test measures that case.
A whole-line read needs its last beat. The same test on the smoke point (one 128-bit manager
port) measures 115 cycles and on Controller (a 64-bit manager port, eight beats per line) 119
cycles (``smoke/perf_miss_latency``, ``controller/perf_miss_latency``, seed 1, same make form;
no target there). The cycles left are the crossbar and bank stages of
the miss before the refill (S1 to S4), the manager's cycle before AR, the CRIT's S1, S4 and S5,
and the crossbar and front-end registers of the response.

Throughput arguments
--------------------

Hit bandwidth (3.4 of 4 beats per cycle, four ports, random resident lines)
  A bank accepts one request per cycle and reads a whole line (512 data bits and 64 check bits)
  from its data array in one access, so one bank can serve one line, four 128-bit beats, per
  cycle. Four ports each draining one beat per cycle need one line every four cycles per port,
  one line per cycle in all: a quarter of the capacity of four banks. Random lines spread
  uniformly over four banks; a bank that receives two requests in a cycle holds the second in the
  crossbar's queue of that requester and bank for one cycle, and the requester's next requests
  to other banks pass meanwhile. The response path carries a whole line per cycle per port into the
  reorder buffer, which drains at one beat per cycle; with 32 reads outstanding per port and the
  ~9-cycle round trip, each port keeps its R channel busy whenever it has issued eight or more
  lines. The limit is therefore the R channel itself, and the target is reached with margin
  unless the random pattern collides on one bank for long runs.

Miss bandwidth (0.9 beats per cycle per manager port, 100-cycle memory)
  A line is four 128-bit beats, so 0.9 beats per cycle is 0.225 lines per cycle per manager
  port. By Little's law that needs 0.225 x (100 + about 20 cycles of cache and manager latency) =
  27 refills in flight per manager port. Each manager port serves two banks of 16 MSHRs, 32 in
  all, with unique downstream IDs, so 32 refills can be outstanding; the front ends allow 32 reads
  per port, 128 in all. Under random lines the banks' shares of those reads differ from moment
  to moment: a bank often has more reads than its 16 MSHRs, eight wait-table entries, four
  request-window entries and its crossbar request register hold, while another has fewer than
  the 13 or 14 refills its manager port needs from it. The excess waits in the crossbar, in the
  header buffer of its requester (``xbar.rst``, "Queues per requester"), which the requester's
  banks share: up to 16 of a port's requests for a bank that takes nothing more wait there while
  the port's requests to the other banks pass them, so those banks keep their MSHRs busy and
  the refills of both banks of a manager port stay outstanding. A port stops only when all 16
  entries hold waiting requests. With queues of a fixed two entries per requester and bank, a
  port stopped as soon as two of its requests waited for one full bank, and the other banks'
  MSHRs went idle behind it. Measured by ``perf_miss_bw_steady`` (every port offers a read of a
  new random line in every cycle while it has fewer than 32 outstanding; R beats per cycle of
  each manager port over 2,500 cycles of steady state; ``dv/scripts/run_test.sh`` on a Gateway
  build of ``make BUILD=<b> COVERAGE=0``, seeds 1 to 120): with the shared buffers the lower
  manager port gave 0.918 at worst (seed 118) and 0.937 at worst over seeds 1 to 48, and every
  seed met 0.9; with the two-entry queues (RTL of commit ``148cdd4``) seeds 35, 87, 90, 111 and
  118 missed it (0.849, 0.892, 0.896, 0.877 and 0.840), which ``tests_gateway.list`` runs.
  Write-backs of dirty victims use the write channel and do not consume
  read bandwidth. With every victim dirty each refill brings one write-back, and a write-back
  takes about as long as a refill (100 cycles to B, plus the cache's and the manager's cycles),
  so about as many write-backs must be outstanding: a bank's write-back buffer holds a line's
  data only until the manager takes it (the eight data entries) and follows the write to its B
  with an acknowledgement record, ``max(NumMshr, NumWb)`` = 16 per bank, 32 per manager port.

Atomics (64 AtomicLoad-adds to one address, one per four cycles after the first)
  The atomic unit (``axl_amo``) is the bank's sixth stage S6, after S5. A read-modify-write locks
  the line: the atomic is a set hazard in S4 to S6, so no other access to its set passes S3 until
  the result is in the write merge buffer. A following atomic to the same line is held at S1 for
  one cycle while the first is in S2. It is exempt at S3 from the first one's hazard while that
  one is in S5 or S6, and reads the first one's result from the merge buffer at its own S5
  (written there at the end of S6): no array round trip and no replay. The bank thus sustains one
  atomic per two cycles to one line; the front end and crossbar set the end-to-end rate
  (``bank.rst``, "Atomics").

Prefetch (90% of demand hits after each stream's first four lines, eight ascending streams)
  Demand misses train a table of streams; a stream is confirmed after two consecutive lines and
  then runs ahead of the demand pointer by its depth (initially 4 lines; the prefetch pointer may
  run into the following 4 KiB page). A demand access that finds its line still in flight from a
  prefetch raises that stream's depth by one when the stream is held by its depth, taking the line
  from the free budget or else from the stream least recently hit in flight, within the global
  budget. A demand read counts as a hit for this target only when its line is resident (an
  in-flight hit is counted separately and reported). A stream whose demand rate is one line per
  ``T`` cycles needs a depth of about ``(100 + 20) / T`` lines to hide a 100-cycle memory; eight
  streams share the 64-line budget, eight lines each, which covers ``T`` of 15 cycles or more; the
  MSHR reserve of a quarter per bank limits eight streams to ``T`` of about 21 cycles or more, and
  the start of a stream costs about seven lines, so the figure holds for streams of about 74 lines
  or more (``pf.rst``). The prefetch test states its demand rate; at higher rates the budget, not
  the mechanism, limits the figure.

Controller under misses (measured; no target)
  The specification's throughput targets are Gateway's. On Controller two figures are measured
  and explained here, with ``make BUILD=<b> <b>/test/controller/<test>.1.res`` (seed 1; the
  figures are the tests' ``PERF`` lines). Before: the RTL with a 2-entry wait table, one atomic
  miss per bank and a 4-entry merge buffer; after: the depths of the configuration table.

  ``perf_hit_under_miss``: port 1's hit bandwidth while port 0 misses, relative to port 0 idle,
  0.787 before and 0.834 after on the bank-depth change alone; 0.812 on this release's merged
  RTL (front end and crossbar rework included; ``.ci/run`` clean clone, seed 1); Gateway's target of
  0.95 is not Controller's. Controller has one
  bank, so port 0's misses and port 1's hits share one request window, one wait table and four
  MSHRs. Port 0 sends more misses than there are MSHRs, atomic misses and stores to lines in
  flight: each waits, first in the wait table and, once it is full, by holding the window, which
  stops port 1's hits behind it until an install or another freed resource lets the oldest
  request go. The table was full in 49.0% of the run's cycles with two entries and 32.9% with
  four (``bank.rst``, "Wait table occupancy"), and two atomic misses now overlap; the rest of the
  loss is the holds that remain, since every miss beyond the fourth waits for an install, about
  110 cycles, and the installs, targets and critical answers of the refills take S1 slots ahead
  of requests. Closing the gap would need more MSHRs (the configuration's four) or a wait table
  that parks every waiting miss; neither was built.

  ``perf_miss_bw_dirty``: 0.272 R beats per cycle on the one 64-bit manager port with every
  victim dirty, before and after. Little's law bounds it: four MSHRs, each holding a refill for
  the 100-cycle memory plus about 18 cycles of cache and manager latency, give 4 lines x 8 beats
  / 118 cycles = 0.27 beats per cycle. The write-backs do not limit it (the write channel carried
  0.124 W beats per cycle). Depths of the wait table or merge buffer cannot change it; only
  ``NumMshr`` does, and 0.9 beats per cycle would need about 14 refills in flight.

Record widths and where they are stored
---------------------------------------

A record between units is as wide as the throughput through that interface needs; what a unit
stores of it is only what that unit uses, and line-wide storage is RAM. This section fixes the
widths, the records and the storage; where this release does not build them yet, the paragraph
"State in this release" says so and ``known_issues.rst`` lists it.

Response beat width
  The response path (bank, crossbar, reorder buffer) moves beats of ``RspBeatBits = 256`` bits
  (``axl_pkg``), half a line, two beats per line, on every configuration. The argument, per
  configuration, from the three targets the width serves:

  - Hit bandwidth. Gateway: four 128-bit ports drain at most 4 x 128 = 512 bits per cycle in
    all (the target, 3.4 of 4 beats, is 435). Random lines spread over four banks, so a bank's
    average share is a quarter of that, 128 bits per cycle; a bank that sends 256 bits per cycle
    has twice its share, and a port's link from the crossbar into its reorder buffer (256 bits
    per cycle) twice its R channel. Two ports reading one bank in the same cycles (the
    collisions of random lines) need 256 bits per cycle of that bank: a 256-bit beat serves them
    at their full rate, a 128-bit beat at half. Controller: two 64-bit ports, 128 bits per cycle
    in all, share one bank; 256 bits per cycle is twice that, which leaves room for the
    responses without data (write acknowledgements, atomics' acknowledgements, maintenance) and
    for the miss responses that share the bank's response path. Smoke point: three 64-bit ports
    (192 bits per cycle) over two banks (512). A whole line per transfer (512 bits) would be
    four times Gateway's need and is not built.
  - Hit latency (7 cycles from the AR handshake to the first R valid on Gateway, "Hit-latency
    budget"). A port beat (64 or 128 bits, aligned) lies in one half of the line, so the first
    R beat of any burst segment is in one response beat. The bank sends the half that holds the
    request's first byte first (``addr[5]``; for a FILL or CRIT answer, the primary target's
    address): the front end's bypass forwards the first R beat from that response beat as it
    would from a whole line, and the budget's rows are unchanged. The other half follows on the
    next transfer of the same path and is read from the reorder buffer's line RAM for the later
    R beats.
  - Miss bandwidth (0.9 beats per cycle per manager port, 115 bits per cycle of 128-bit
    beats). Refill data reaches the MSHR as fill beats of ``MemDataW`` without passing the
    response path; the response of a miss is two response beats, once per line, so the response
    path is not the limit.

Response interface
  ``axl_rsp_t`` is one response beat: ``src``, ``tag``, ``op``, ``resp``, ``exokay``,
  ``pf_drop`` (the same on every beat of a response), ``beat`` (which half of the line the
  beat carries: bytes ``32 beat`` to ``32 beat + 31``), ``last`` (the response's last beat),
  ``data`` (256 bits) and ``poison`` (four flags, one per 64-bit word of the beat). Valid/ready
  per beat, from the bank through the crossbar to the requester named in ``src``. A response
  to an operation with line data (READ, SPM_READ, ATOMIC) has two beats: the critical half
  first (above), then the other, ``last`` on the second; every other response (writes,
  prefetches, maintenance, SYNC) is one beat with ``last`` set and ``data`` and ``poison``
  zero. A response whose ``resp`` is not OKAY keeps its beat count (its data is zero). The two
  beats of a response are never interleaved with another response on the same path: the bank
  sends them on consecutive transfers of its response output, and the crossbar's arbiter of a
  requester moves to another bank only after a ``last`` beat, so a requester receives the
  beats of one response back to back in transfer order.

Requests
  The command of a request (operation, address, requester, tag, attributes, atomic fields,
  ``need_words``; about 150 bits) crosses every hop as one record, ``axl_req_cmd_t``, declared
  once in ``axl_pkg`` and used by the front end, the crossbar and the bank (no private copies).
  Write data, strobes and the atomic compare value exist only for WRITE, ATOMIC and SPM_WRITE.
  Specified: they travel beat-wide, as write beats of ``RspBeatBits`` data bits with their 32
  strobes, from the front end's write assembler (which packs the port's W beats of one line
  segment into a write beat, no line buffer) through a write data channel of the crossbar
  (routed with the command's bank and order, stored in the crossbar only in a beat register
  per bank) into the bank's write data store, written beat by beat under the store entry that
  the command is given at acceptance; the request record then carries the command only. One
  request per bank per cycle is what the hit-bandwidth argument needs; a line write takes two
  write beats, so a bank takes at most one line write every two cycles, which is twice the rate
  of four ports writing 128 bits per cycle into four banks.

Storage
  Line-wide storage sits in RAM through ``axl_ram_1p``/``axl_ram_2p`` where its access pattern
  allows one read and one write per cycle (tag and data arrays, reorder-buffer lines, the
  bank's write data store, queues built on ``axl_fifo_ram``); the rest is flops, with every
  register group that shares an enable clocked through one clock gate (``axl_cg_reg`` and the
  storage of the FIFOs, spill registers and flop RAMs, ``common_cells.rst``). Which array is on
  which macro on ASAP7 is listed in ``synthesis.rst``. On the response path: the bank's
  response queue holds each response's fields in flops and its line data in a RAM of two
  halves, and sends beats from a beat-wide output register; the crossbar holds one
  beat-wide register per requester; the reorder buffer writes each beat into the half of its
  line RAM that the beat names (``RamParts = 2``, one array per half) and a slot counts as
  arrived with its last beat. No line-wide register is on the response path.

Depths from the configuration
  Sizes that serve throughput follow the configuration: the crossbar builds its per-requester
  bank queues only with more than one bank (with one bank a waiting request has nothing to
  block and stays in its requester's request register), and its response register is a plain
  register (every requester takes a response in the cycle it is valid); the reorder buffer's
  bypass candidates are ``cfg_rob_cand`` (two per bank: Gateway 8, Controller 2, smoke point 4),
  loaded from registered state only.

State in this release
  Built: the one command record ``axl_req_cmd_t``; the crossbar's depths from the
  configuration and its plain response register; the bypass candidates from the configuration,
  loaded from registered state. Not built yet (``known_issues.rst``): the response path still
  moves a whole line per transfer (``axl_rsp_t`` holds the line in ``rdata`` with eight poison
  flags; the bank's response queue, the crossbar's response registers and the reorder buffer's
  first-beat paths are line-wide), and write data still travel with the request as one line
  (``wdata``, ``wstrb``, ``amo_cmp`` in ``axl_req_t``), so the crossbar keeps a data slot per
  requester and bank and a line-wide request register, and the front end's write assembler its
  line buffer and payload entries.

Unit documents
--------------

``common_cells.rst``, ``fe.rst``, ``xbar.rst``, ``bank.rst`` (pipeline, MSHR file, replacement,
write-back buffer, write merge buffer, atomic unit, ECC and scrubber), ``pf.rst``, ``lpf.rst``,
``maint.rst``, ``mem_mgr.rst``, ``registers.rst``, ``integration.rst``, ``test_plan.rst``,
``known_issues.rst``.
