Stream prefetcher microarchitecture
===================================

This document describes ``axl_pf``, the central stream prefetcher. Its ports are those of the
architecture specification, section "Unit boundaries", entry "Stream prefetcher"; it is
requester ``NumPorts`` of the crossbar. It learns ascending, descending and constant-stride line
streams (up to ``MaxStride`` = 8 lines) from the training events of every bank, issues
``AXL_OP_PREFETCH`` line requests ahead of each stream inside its 4 KiB page (a confirmed ascending
stream also in the page after it, "Page and window rule"), gives every stream
its own depth that starts from the observed gap between its first events and adapts to in-flight
hits under the global line budget, sends a bank only as many prefetches as its MSHRs beyond the
reserve allow (exact per-bank credits), and issues a line again when the bank drops it (at most
``MaxReissue`` = 3 times; then the line is abandoned, a prefetch being a hint).

.. contents::
   :local:

Files and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``rtl/pf/axl_pf_pkg.sv``
     - private constants and records: page geometry, stream table entry, training event after
       intake, update action, the varying fields of an issued request
   * - ``rtl/pf/axl_pf.sv``
     - top: intake, training and issue connected; interface assertions
   * - ``rtl/pf/axl_pf_evt.sv``
     - event intake: per-bank FIFOs, round-robin arbiter, output register
   * - ``rtl/pf/axl_pf_train.sv``
     - stream table, match stage M, update stage U (training and pointer rules)
   * - ``rtl/pf/axl_pf_depth.sv``
     - depth and budget rules of U (start depth from the gap, free budget, donor)
   * - ``rtl/pf/axl_pf_age.sv``
     - age matrix (exact least-recently-used order), used twice by the training unit
   * - ``rtl/pf/axl_pf_issue.sv``
     - eligibility I1, stream and slot choice I2, per-bank credits, re-issue of dropped lines,
       request spill register, slot release
   * - ``rtl/pf/pf.f``
     - file list (its own files only; the package, ``+incdir+rtl/include`` and the common cells
       come from the top-level list)

Parameter ``Cfg`` (``axl_pkg::axl_cfg_t``, default ``axl_pkg::CfgGateway``); ``NumBanks`` is a
local parameter of the port list. Common cells used: ``axl_fifo``, ``axl_rr_arb``,
``axl_prio_enc``, ``axl_spill_reg``.

.. list-table:: Sizes per configuration
   :header-rows: 1

   * - Quantity
     - Gateway
     - Controller
     - Smoke point
   * - Stream table entries ``NumStreams``
     - 16
     - 2
     - 4
   * - Budget slots ``PfBudget`` (request tags)
     - 64
     - 8
     - 16
   * - Largest depth of one stream ``MaxDepth = min(PfBudget, 32)``
     - 32
     - 8
     - 16
   * - Largest stride ``MaxStride`` (lines, either direction)
     - 8
     - 8
     - 8
   * - Latency constant ``PfLat`` of the start depth (cycles)
     - 160
     - 160
     - 160
   * - Event FIFOs (two entries of ``axl_pf_event_t`` each)
     - 4
     - 1
     - 2
   * - Prefetch credits per bank (``NumMshr`` less the reserve, see "Credit rule")
     - 16 - ``pf_mshr_reserve`` (15 at the reset value 1)
     - 4 - ``pf_mshr_reserve`` (3 at the reset value 1)
     - 8 - ``pf_mshr_reserve`` (7 at the reset value 1)

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Port
     - Dir
     - Use
   * - ``csr_i`` (``axl_csr_t``)
     - in
     - ``pf_enable``, ``pf_part_enable``, ``pf_max_depth``, ``pf_budget``, ``pf_streams``,
       ``pf_mshr_reserve`` (section "Register fields"); ``hash_mask`` (bank of a line, for the
       credits); ``spm_base`` (scratchpad window, never prefetched); the other fields are not
       read. Every field read is registered in the unit before any logic uses it (section
       "Register values in use")
   * - ``evt_valid_i[NumBanks]``, ``evt_i[NumBanks]`` (``axl_pf_event_t``)
     - in
     - training event strobe of each bank, no backpressure
   * - ``mshr_free_i[NumBanks]``
     - in
     - free MSHR count of each bank
   * - ``req_valid_o``, ``req_ready_i``, ``req_o`` (``axl_req_t``)
     - out, in, out
     - prefetch request: ``op = AXL_OP_PREFETCH``, ``src = AXL_SRC_PF``, ``tag`` = budget slot,
       ``addr`` = line address (offset zero), ``part`` and ``pf_hint`` of the stream,
       ``alloc = 1``, ``qos = 0``, every other field zero
   * - ``rsp_valid_i``, ``rsp_ready_o``, ``rsp_i`` (``axl_rsp_t``)
     - in, out, in
     - the bank's single answer to each prefetch (``rsp.tag`` = slot); ``rsp_ready_o`` is
       always high, since every answer has a slot waiting for it; ``tag`` and ``pf_drop`` are
       used
   * - ``pmu_pf_issued_o``
     - out
     - one-cycle strobe per prefetch request handed to the crossbar, from a flop: high in the
       cycle after each handshake of ``req_valid_o`` and ``req_ready_i``, a re-issued dropped
       line included; counted by the register block. Registered so that no path runs from
       ``req_ready_i`` (the far end of the crossbar's ready path) to an output of the unit

Events, as the bank sends them: ``AXL_PFE_DEMAND_MISS`` (a demand read or write allocated an
MSHR), ``AXL_PFE_INFLIGHT_HIT`` (a demand access merged into an MSHR opened by a prefetch),
``AXL_PFE_PF_HIT`` (first demand hit on a resident line filled by a prefetch). Events with the hint
``AXL_PF_NONE``, events of a partition whose ``pf_part_enable`` bit is clear, and the reserved
kind are discarded at intake; the reserved hint is treated as normal.

State
-----

Stream table entry (``axl_pf_stream_t``)
  ``valid``; ``conf`` (confirmed: the stride is known); ``page`` (line address bits above the
  4 KiB page offset, 28 bits); ``last`` (demand pointer: line offset in the page of the latest
  event ahead of it); ``next`` (line offset of the next line to prefetch, in the page given by
  ``crossed``); ``crossed`` (the prefetch pointer is in the page after ``page``; only a confirmed
  ascending stream sets it); ``done`` (the prefetch pointer has left the pages the stream may
  issue in: below its page for a descending stream, past the page after it for an ascending
  one; the stream issues nothing until the demand moves it); ``stride``
  (signed line distance between consecutive lines of the stream, -8 to -1 or 1 to 8; +1 while
  not confirmed); ``depth`` (budget lines of the stream: steps of ``stride`` that the prefetch
  pointer may run ahead of ``last``); ``need`` (the depth the stream's own rate needs: its
  start depth, set on ALLOC and at confirmation, ``MinDepth`` after retraining; the floor below
  which the stream gives no line to another while it has lines in flight); ``age`` (cycles since the stream's first event, saturating
  at 255); ``part`` and ``hint`` of the first access. ``valid``, ``conf``, ``last``, ``next``,
  ``crossed``, ``done``, ``stride``, ``depth``, ``need`` and ``age`` are reset; ``page``, ``part`` and
  ``hint`` are written only when the update stage writes the entry.

Budget in use ``B``
  ``min(csr_i.pf_budget, PfBudget)``, at least 1; registered with the other register fields.

Free budget ``free_q``
  Lines of ``B`` held by no stream. Invariant (assertion ``a_budget_kept``): ``free_q`` plus the
  depths of all valid entries equals ``B`` at every cycle.

Two age matrices (``axl_pf_age``, ``N (N - 1) / 2`` flops each)
  ``u_lru``: order of updates, for the replacement of a stream. ``u_lrh``: order of in-flight hits,
  for the choice of the donor of depth (below).

Budget slots
  ``slot_free_q[PfBudget]`` (reset all free), per slot the entry that issued it, its line, its
  bank, partition and hint, and the control bits (reset clear):

  - ``retry_q``: the bank dropped the slot's prefetch and the slot waits to issue it again;
  - ``slot_try_q`` (2 bits): re-issues of the slot's line so far, 0 to ``MaxReissue``;
  - ``slot_det_q`` (detached): the slot was issued before the unit was last off ("Dropped
    prefetches"); it belongs to no entry and its answer only frees it;
  - ``slot_blk_q``: registered each cycle, the slot's line is in the scratchpad window in use
    or its partition's ``pf_part_enable`` bit is clear: a waiting slot with it set is released,
    never issued again.

  A slot is the request tag and stays busy from issue until the bank's answer that frees it (an
  answer without ``pf_drop``, or with it after the last re-issue, or to a detached slot) or
  until it is released while waiting. Only slots below ``B`` are taken, and a change of ``B``
  detaches every busy slot, so every busy slot that is not detached is below ``B``: at most ``B``
  prefetches of the entries are in flight or waiting to be issued again (assertions
  ``a_budget``, ``a_budget_in_use``); after ``pf_budget`` is lowered, prefetches already in
  flight in slots at or above the new ``B`` still complete, detached. ``inflight_q[NumStreams]``
  counts the busy slots of each entry that are not detached.

Register values in use
  Registered once from ``csr_i`` in ``axl_pf`` (``p_csr``): ``pf_enable``, ``pf_part_enable``,
  ``pf_mshr_reserve``, the limited ``pf_max_depth``, ``pf_budget`` and ``pf_streams``, the
  scratchpad window bits ``spm_base[39:log2 CacheBytes]`` (``spm_in_q``) and ``hash_mask``
  (``hash_q``). The window in use, ``spm_q`` in the issue unit, takes ``spm_in_q`` only in a
  cycle when the request spill register is empty; while the two differ no request enters the
  spill register, so the window in use never changes while a request waits at the port.
  The issue block: ``cfg_new_q`` (``axl_pf``) is set for one cycle after ``hash_q`` or the
  registered ``pf_part_enable`` takes a new value, ``spm_new_q`` (issue unit) for one cycle
  after ``spm_q`` does (the I1 registers were computed from the old value); no request, new or
  re-issued, enters the spill register in such a cycle.

Credit state
  ``out_q[NumBanks]``: prefetches sent to each bank and not yet answered (issued minus
  answered, a re-issue counted again; at most ``NumMshr``); ``mshr_free_q`` (``mshr_free_i``
  registered).

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - intake
     - each bank's event enters its two-entry fall-through FIFO; a round-robin arbiter over the
       FIFO heads loads the output register, which splits the line into page and offset. No
       arithmetic on the page here (the path starts at the unit's input ports). One event per
       cycle leaves.
   * - M
     - the event is compared with every entry at once: same page (``same``), or a confirmed
       ascending entry whose ``last`` is in the last ``MaxStride`` lines of the previous page
       while the event is in the first ``MaxStride`` lines of its page (``cont``). The
       previous-page test is ``page + 1 == evt.page`` without an adder: for every bit ``i``,
       ``page[i] ^ evt.page[i]`` equals the AND of ``page[i-1:0]`` (1 for ``i = 0``), the
       prefix AND coming from the entry's flops; an entry in the last page (``page`` all ones)
       continues into no page. The entry that
       U writes in this cycle is forwarded (its table value is stale). Action: SAME, else CONT,
       else ALLOC for a demand miss (victim: lowest invalid entry below ``pf_streams``, else the
       least recently updated entry below ``pf_streams``), else nothing (a hit event without a
       stream). The donor (least recently in-flight-hit valid entry, not the destination, with
       a line of depth above its floor: ``need``, or ``MinDepth`` when it has no line in flight)
       is chosen here. Destination, donor and event are registered.
   * - U
     - reads the destination and the donor as they are now, applies the training rules and the
       budget rules below, and writes the entry (and the donor's depth) at the clock edge.
   * - I1
     - per entry, registered: eligible (rule below), and the bank of the next line (the crossbar
       hash, with ``hash_q``, of the next line ``{page + crossed, next}``); per slot, registered:
       ``slot_blk_q``. The 28-bit increment ``page + crossed`` is computed from the table's
       flops, beside the run-ahead product, and feeds only I1's registers and, through the
       grant's select, the data registers of I2 (the request's line, the slot's line): no
       control decision of I2 reads it.
   * - I2
     - nothing enters the spill register while ``cfg_new_q`` or ``spm_new_q`` is set or
       ``spm_in_q`` differs from ``spm_q``. A waiting slot that is not blocked (``slot_blk_q``
       clear) and whose bank (the slot's registered bank) has a credit (rule below) goes first,
       lowest slot index first (``axl_prio_enc`` ``u_retry``). Otherwise the candidates are the
       eligible entries that U does not write now, did not write in the last cycle and did not issue
       in the last cycle (their I1 result may be stale), and whose next line's bank (``bank_q``,
       from I1) has a credit; a round-robin arbiter picks one, the lowest free slot below ``B``
       (``axl_prio_enc``) becomes its tag, and the entry's ``next`` advances by ``stride`` (with
       ``crossed`` and ``done``: "Page and window rule"). The request enters the spill register; the
       bank counted for it (``out_q``) and kept in the slot is ``bank_q`` of the
       winner. In a cycle without a response, a waiting slot that is blocked is released
       (a second priority encoder, ``u_rel``, lowest index first).
   * - out
     - ``axl_spill_reg`` of the fields that vary (``axl_pf_req_t``: line address, slot tag,
       partition, hint; 45 bits per entry): ``req_valid_o`` from a flop, one request per cycle.
       ``req_o`` is that record with the constant fields added after the register (operation
       ``AXL_OP_PREFETCH``, source ``AXL_SRC_PF``, ``alloc`` set, byte offset and every other
       field zero).

Latency: a bank event is in U two cycles after ``pf_evt_valid_o`` (FIFO empty, output register
free), the table is written at the end of U, and a line that becomes eligible is on
``req_valid_o`` three cycles after U. The unit issues at most one line per cycle; one entry at
most every other cycle. A response releases its slot (or marks it for a re-issue) and
decrements its bank's ``out_q`` one cycle after it arrives.

Eligibility (I1)
  An entry may issue its next line when it is valid, not ``done``, not held, its partition's
  ``pf_part_enable`` bit (registered) is set, the page of that line (``page + crossed``) does
  not pass the top of the address space (no carry out of the increment: an entry in the last
  page never issues into the page after, which would be page 0) and is outside the scratchpad
  window in use (``spm_q``), and the line is within its run-ahead: ``(next + 64 * crossed - last) *
  sign(stride)`` is at most ``depth * |stride|`` lines (confirmed entries), or ``next`` is
  ``last + 1`` in the same page (entries not confirmed: the one line after the first event, see
  training). The distance counts lines from the demand pointer, across the page boundary for a
  pointer in the page after.

Training rules (U)
------------------

Distances below are line offsets within the stream's page; ``d = off - last`` is the distance
of the event from the demand pointer, *ahead* means ``d * sign(stride) > 0``.

Position of the prefetch pointer
  In lines from the first line of the entry's page: ``pos = next + 64 * (crossed + done)`` for an
  entry with ``stride > 0`` (an entry that is not confirmed has ``stride = +1``; its ``done``
  pointer is the line after its page, ``next`` being that line's offset), ``pos = next`` for a
  descending entry that is not ``done`` and below line 0 for one that is. The rules below move
  the pointer to a new position and then place it: an ascending position of 64 to 127 sets
  ``crossed``, 128 or more sets ``crossed`` and ``done``, a negative one sets ``done``, and ``next``
  is the position's offset in its page (``pos mod 64``).

ALLOC (first demand miss without a stream)
  New stream in the victim entry: ``last = off``, ``stride = +1``, ``next = off + 1``,
  ``crossed = 0`` (``done`` when ``off`` is the page's last line: a stream that is not
  confirmed issues only in its own page), ``age = 0``, depth from the budget rules, not
  confirmed. The first miss therefore issues the next line at once. With the aggressive hint
  the stream is confirmed at once (``stride = +1``) and asks for ``MaxDepth``; on the page's
  last line it sets ``crossed`` instead of ``done`` (its next line is line 0 of the page
  after).
SAME, entry not confirmed, event at ``d != 0``
  With ``1 <= |d| <= MaxStride`` the stream is confirmed: ``stride = d``, ``last = off``, the
  depth becomes the start depth of the observed gap (budget rules), and ``next`` becomes
  ``off + d`` or stays where it is when it is already further in that direction (so the line
  issued at the first miss is not issued again; a pointer that stopped after the page's last
  line, at position 64, goes on into the page after when the stream is confirmed ascending).
  With ``|d| > MaxStride`` the entry starts
  again from this event as after ALLOC (``last = off``, ``age = 0``; ``next = off + 1`` only
  when the entry has no line in flight, else ``next`` stays). An entry trained again with lines
  in flight is held (``hold_q``): it issues no new line until all its lines are answered, since
  a later descending confirmation moves ``next`` below the old pointer, onto lines issued
  ascending that may still be in flight (the line after the first miss, kept long by a bank
  drop and its re-issue). Its waiting re-issues go on; a new stream in the entry is not held.
SAME, confirmed, event ahead
  ``last = off``; ``next`` moves to ``off + stride`` when it is behind that line in the stream's
  direction (the demand overtook the prefetches), else stays: the prefetch pointer never moves
  backwards, so no line of a stream is issued twice while in flight (assertion
  ``a_no_dup_line``). A demand miss ahead at ``1 <= |d| <= MaxStride`` with ``d != stride`` in
  the same direction sets ``stride = d`` (a constant stride other than the first one).
SAME, confirmed, demand miss ``MaxStride`` or more lines behind ``last`` (in the stream's direction)
  The demand restarted or turned: train again from the new line as after ALLOC (not confirmed,
  ``stride = +1``, ``next = off + 1``, ``crossed = 0``, ``age = 0``), but only when the entry has
  no line in flight, so that no line in flight is issued again. The entry keeps its depth until
  it is confirmed again.
Other events
  Events at the demand pointer or behind it (later accesses to a line, out-of-order demand)
  change nothing but the in-flight-hit order.
CONT (ascending streams only)
  A confirmed stream with ``stride > 0`` whose ``last`` is in the last ``MaxStride`` lines of its
  page follows a demand event in the first ``MaxStride`` lines of the following page without
  training: ``page`` moves to the event's page and ``last = off``; stride, depth and
  confirmation stay. The prefetch pointer is kept when it crossed into that page before the
  demand (``crossed`` set): its position drops by 64 lines with the page (``crossed`` takes the
  value of ``done``, ``done`` clears), so the lines already issued in the new page are not
  issued again and none after them is skipped. Only when the pointer did not cross (it was
  held by its depth, a credit or a slot in the old page) or the demand overtook it (``pos -
  64`` is below ``off + stride``) does it move to ``off + stride``, as for an event ahead in
  SAME. A descending stream that enters the page below trains again there (ALLOC).

Page and window rule
  A descending stream, and a stream that is not confirmed, prefetches only inside its own 4 KiB
  page: when ``next + stride`` leaves the page, ``done`` is set and the stream issues nothing
  more until a re-training, a replacement (or, ascending, a confirmation or a CONT) moves it. A
  confirmed ascending stream continues into the next sequential page: when ``next + stride``
  passes the last line of its page, ``crossed`` is set and ``next`` takes the offset in the page
  after; passing the last line of that page as well sets ``done``. The prefetch pointer is
  therefore never more than one page ahead of the demand pointer's page, and, by the
  run-ahead, never more than ``depth * stride`` lines ahead of the demand pointer (assertions
  ``a_issue_page``, ``a_issue_reach``); the stream's run-ahead crosses the page boundary before
  its demand does, and the demand's first event in the page after moves the stream there by
  CONT with the pointer kept. A stream that ends in its page, or whose next virtual page is not
  the next physical page, has prefetched up to ``depth`` lines of the page after for nothing
  (at most ``MaxDepth`` lines, with the stream's partition and hint).

  No prefetch is ever issued into the scratchpad window in use (``addr[39:log2 CacheBytes] ==
  spm_q``, the front end's decode of ``spm_base``). The check applies to the page of the line
  that is prefetched (``page + crossed``), not the page the stream trained in, whatever
  ``spm_base`` was when the stream trained: in I1 for eligibility, and per slot for a re-issue
  (``slot_blk_q``). Both are registers one cycle old; they hold for the issue because the line
  of a candidate has not changed since I1 (I2's exclusions), ``spm_q`` changes only while no
  request is in or entering the spill register, and nothing is issued in the cycle after it
  changes (``spm_new_q``). So every request that leaves the port is outside ``spm_q`` as it is
  at the handshake (assertion ``a_no_spm``). A stream whose page after is in the window stops
  at its page end; a waiting slot whose line the window has come to cover is released.

  No prefetch passes the top of the address space: a confirmed ascending stream in the last
  page (``page`` all ones) may set ``crossed`` but is then not eligible, and no CONT leads out
  of that page (assertion ``a_issue_page`` compares pages without wrapping).

Descending streams across a page
  Not followed: a descending stream stops at its page's first line (``done``) and trains again
  in the page below from its first demand miss there (ALLOC, then a second event to confirm),
  so the first lines of every lower page are demand misses or late prefetches. Following them
  would need a second page compare per entry in M (the event's page plus one), on M's path.

Prefetch errors
  The bank answers every prefetch once (``bank.rst``, decision table): PF_DONE on a hit, on an
  MSHR of the line or on a drop, else after the fill. A refill answered SLVERR or DECERR (a
  prefetch into unmapped memory, as a crossing into the page after may be) installs nothing,
  is not reported by the bank (no error record, no interrupt) and answers the prefetcher with
  the error in ``rsp.resp`` and no data (architecture specification, "Error responses";
  ``bank.rst``, "Errors"). The prefetcher reads only ``rsp.tag`` and ``rsp.pf_drop``: the slot
  is freed as for an OKAY answer, the line is not issued again, and the stream goes on. A
  prefetch's answer never goes to a requester port (``rsp.src = AXL_SRC_PF``; the crossbar
  routes it to the prefetcher). No line is installed from a failed refill, so no line is
  corrupted; a later demand read of that line misses and gets its own refill and its own
  response. A demand read that merged into the prefetch's MSHR before the fill (an in-flight
  hit) is a target of that refill and receives its response, as every target of an MSHR does:
  the memory's answer for the line that the demand itself reads.

Depth and budget rules (U)
--------------------------

- A new stream takes one line of budget (``MaxDepth`` with the aggressive hint) from the free
  budget, to which the replaced stream's depth has just returned; if less is there it takes
  all that is there and one line from the donor (when a donor has one; with nothing there that
  line is all it gets). Its ``need`` is that target (1, or ``MaxDepth``).
- Start depth, at confirmation: ``want = min(MaxDepth, 1 + floor(PfLat / gap))``, where ``gap``
  is the entry's ``age`` (cycles from its first event to the confirming one, at least 1) and
  ``PfLat = 160`` cycles: the specification's 100-cycle memory plus about 60 cycles of request,
  refill, fill and install in the bank and of the event and issue path here. A stream whose lines
  come every ``gap`` cycles needs about ``PfLat / gap`` lines in flight. The quotient is not a
  divider: ``1 + floor(PfLat / gap)`` is one plus the number of constants ``floor(PfLat / j)``,
  ``j = 1 .. MaxDepth - 1``, at or above ``gap`` (a thermometer of 8-bit compares). The stream
  moves to ``want`` with lines from the free budget, as far as they go (and returns lines above
  ``want`` to it); when they do not reach ``want`` (the free budget is then all taken, nothing
  is left free) it also takes one line from the donor. ``need`` becomes ``want``, whatever the
  stream got. So a new or confirmed stream (a "set") steals exactly when its own depth plus the
  free budget is below its target and a donor has a line: the same rule as an existing stream
  that asks for a line with nothing free.
- In-flight hit: a demand access merged into a prefetch's MSHR on a line ahead of ``last`` (or on
  a page crossing) raises the stream's depth by one, up to ``MaxDepth``, whether the stream is
  held by its depth, by a missing credit or by a missing slot. Later accesses to the same line
  raise nothing, so a stream gains at most one line per line of demand.
- The line comes from the free budget, else from the donor. The donor is the least recently
  in-flight-hit stream with a line above its floor: its ``need`` while it has lines in flight,
  ``MinDepth`` (one) once it has none (a stream that ended, or that is held). A stream that
  raised its depth on in-flight hits gives back only what it gained, so streams that are late
  at their start (the memory congested by every stream's start at once) cannot take depth that
  a stream running in time needs for its own rate. After a donor gives a line it counts as just
  hit, so that successive lines come from successive streams instead of draining one. A new
  stream also counts as just hit. One line moves from a donor per event.
- A stream with less depth than its ``need`` (allocated or confirmed while neither budget nor
  donor had enough) asks for one line at each of its events, from the free budget, else from
  the donor.
- Retraining (a far event, or a demand miss far behind) sets ``need`` to ``MinDepth``; the depth
  stays and is given up to donors as for any stream.
- The floors fit the budget on Gateway: eight streams at ``T = 32`` need 6 lines each, 48 of
  the 64; the rest serves in-flight-hit raises. Where the floors of the valid streams exceed
  ``B`` (more streams, or shorter gaps), a new or confirmed stream gets what is free, one line
  from a donor above its floor, or nothing, and asks again at its next events; streams that
  have ended (no line in flight) give down to one line.
- ``pf_enable`` low, or a change of ``pf_budget``, ``pf_max_depth`` or ``pf_streams``, returns
  the whole budget to ``free_q`` (as the new ``B``) and clears the table; the slots of the
  cleared entries are released or detached ("Dropped prefetches").

Depth limits the run-ahead only; lines behind the demand pointer (in-flight hits) are still in
flight and hold their slots. The global limit is the slot pool: never more than ``B`` prefetches
are in flight or waiting to be issued again, and a stream that finds no free slot waits.

Credit rule (I2)
----------------

Per bank ``k`` the unit counts ``out_q[k]``: prefetches it sent to bank ``k`` and that the bank
has not answered yet. The bank of a new line is ``bank_q`` of its entry (I1), that of a re-issue
the slot's bank kept at the first issue; the answer decrements the slot's bank. A prefetch (new
or re-issued) goes to bank ``k`` only when both hold:

- ``out_q[k] < NumMshr - pf_mshr_reserve``: the prefetches outstanding at a bank never exceed
  the MSHRs that the reserve leaves to prefetches, however many of them are still on their way;
- ``mshr_free_q[k] > pf_mshr_reserve``: the bank's own free count, one cycle old, is above the
  reserve, the level at which the bank answers a prefetch miss without allocating.

Both counts are exact; nothing is estimated over a time window. ``out_q[k]`` rises in the cycle
of the issue and falls one cycle after the answer, so consecutive issues to one bank see each
other. The free count does not yet show prefetches on their way (spill register, crossbar, the
bank's request window and S1 to S4, about 8 cycles unloaded): a prefetch that finds the bank at
its reserve on arrival (because of those, or of demand misses that came first) is dropped by the
bank and issued again (next section); the first rule bounds how many can be on their way. The
``pf_mshr_reserve`` MSHRs of every bank stay for demand misses. A reserve of ``NumMshr`` or more
would stop all prefetches (the register block refuses such a write: register document, "Access
rules and errors"); a reserve of 0 lets prefetches use every MSHR.

Dropped prefetches
  An answer with ``rsp.pf_drop = 1`` frees the credit (``out_q[k]`` falls). The bank drops a
  prefetch at its MSHR reserve, but also for good: no victim way, or every way of the partition
  given to the scratchpad. So a line is issued again a bounded number of times:

  - an answer with ``pf_drop`` to a slot that is not detached and whose line has been re-issued
    fewer than ``MaxReissue`` = 3 times (``slot_try_q``) keeps the slot: it keeps its line and
    bank and waits (``retry_q``);
  - such an answer after the ``MaxReissue``-th re-issue frees the slot, and the line is
    abandoned (the stream does not move back; the demand misses on it, as without a prefetch);
    a line is therefore issued at most ``1 + MaxReissue`` times (assertion ``a_reissue_bound``).

  A waiting slot is issued again under the same tag, ahead of new lines, when its bank has a
  credit, the unit is on, its line is outside the window in use and its partition's
  ``pf_part_enable`` bit is set (``slot_blk_q`` clear); a re-issue obeys the credit rule and the
  issue blocks (above) as a new line does. A waiting slot whose line is in the window, or whose
  partition is disabled, is released instead (one per cycle, in cycles without a response: the
  answer takes the slot-release port then): its entry's lines in flight count falls, so no
  entry stays busy, or held, for a line that will never go. The stream's pointers do not move
  back, so the line is prefetched again without issuing any other line twice.

  While the prefetcher is off (``pf_enable`` low, or the one cycle after a change of
  ``pf_budget``, ``pf_max_depth`` or ``pf_streams``) the table is cleared and, in every such
  cycle, all waiting slots are released at once and every busy slot is detached
  (``slot_det_q``); the lines in flight counts of all entries return to zero. A detached slot
  counts for no entry: its answer frees it whatever ``pf_drop`` says (no re-issue for a cleared
  stream, nor in a slot at or above a lowered ``B``) and changes no entry's count, so an entry
  reused after the clear starts with no line in flight. Issuing into a slot clears its detached
  bit and its re-issue count.

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Effect
   * - ``pf_enable``
     - off: the table is cleared, issue stops; requests already issued are still answered
   * - ``pf_part_enable[p]``
     - clear: events of partition ``p`` are discarded at intake (neither train nor raise depth),
       an entry of partition ``p`` issues nothing, and a waiting slot of partition ``p`` is
       released instead of issued again
   * - ``pf_max_depth``
     - ``MaxDepth`` in use: ``min(pf_max_depth, PfBudget, 32)``, at least 1
   * - ``pf_budget``
     - ``B = min(pf_budget, PfBudget)``, at least 1: lines of depth in all and slots in use
   * - ``pf_streams``
     - entries in use: ``min(pf_streams, NumStreams)``, at least 1; entries at or above it are
       never allocated
   * - ``pf_mshr_reserve``
     - MSHRs per bank left to demand misses (credit rule); reset value ``NumMshr / 16``, at
       least 1 (section "Lines in flight at the start")

The register values are registered once here (``p_csr``, "Register values in use"); no path
runs from ``csr_i`` to any register but those. A change of ``pf_max_depth``, ``pf_budget`` or
``pf_streams`` clears the table in the cycle after it is seen (as ``pf_enable`` low), so that the
budget invariant holds for the new ``B``. ``pf_part_enable``, ``hash_mask`` and ``spm_base`` act
without a clear: the registered value is used from the cycle after the change (``spm_base``: once
the spill register is empty), and in its first cycle nothing is issued (``cfg_new_q``,
``spm_new_q``), so that
no issue reads an I1 register computed from the old value. ``pf_mshr_reserve`` acts from the
cycle after it changes.

Hazards
-------

- M and U on the same entry: M sees the table before U's write. An event in the page that U's
  entry will hold is sent to that entry (forwarding of the destination); an event that could
  continue the stream U is changing is held in M for one cycle; a victim is never the entry U
  writes. U reads the destination and the donor after the previous U write has landed.
- Donor: M's donor choice may be stale by one U write; U checks the donor's depth, ``need`` and
  lines in flight again and moves a line only if it still has one above its floor (assertion
  ``a_steal_floor``).
- Issue and update: I1's eligibility is one cycle old. Entries that U writes now or wrote last
  cycle, and the entry issued last cycle, are not candidates, so every field that I1 read of the
  issuing entry is what it was in I1's cycle (assertion ``a_issue_fresh``); other changes to an
  entry (a response freeing a slot) only make it more eligible. A register value that I1 read
  (window, hash, partition enables) is fresh by the issue block (assertion ``a_issue_cfg``). A
  hold set by U is
  in I1's eligibility from the cycle after U, while the entry is still excluded as written last
  cycle (assertion ``a_issue_held``).
- ``next``, ``crossed`` and ``done`` are advanced by issue and may be set by U in the same cycle
  only for an entry that is not a candidate, so the two writes never meet. The issue step
  computes the carry out of the page and the crossing from the entry's flops; the grant only
  selects it. A CONT reads ``crossed`` and ``done`` after the last issue of the entry has landed
  (U reads the table as it is now).
- A re-issue takes no stream pointer and no new slot, so it never meets an update of the table.
- Slot writes in one cycle: a new issue takes a free slot, a re-issue a waiting one, an answer
  names a busy slot that is not waiting, a release a waiting slot in a cycle without an answer,
  the off cycle releases waiting slots only; so no two of them name one slot.

Backpressure, queues, reset
---------------------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Depth
     - Full behaviour
   * - event FIFO per bank
     - 2
     - the event is dropped (no backpressure to the bank); observation ``obs_evt_drop``
   * - intake output register
     - 1
     - held while M holds its event
   * - request spill register
     - 2
     - I2 does not issue while the skid entry is full (nor while a new window waits for it to
       empty)
   * - budget slots
     - ``B``
     - I2 does not issue a new line without a free slot below ``B``
   * - per-bank credits
     - ``NumMshr - pf_mshr_reserve``
     - I2 issues nothing to that bank (new or re-issued)

Responses are always accepted. Reset clears the table, the free budget (to ``PfBudget``), the
slots (all free, none waiting, none detached or blocked, re-issue counts zero), the counts, the
credits, the registered register values (the limits to their largest, ``spm_in_q``, ``spm_q`` and
``hash_q`` to zero, ``cfg_new_q`` and ``spm_new_q`` clear) and both age matrices (lower index
older). Datapath registers (page, part, hint, the U event, slot ownership, line, bank, partition and
hint, the I1 bank) are written under enables and not reset.

Assertions
----------

Per module, with the macros of ``axl_assert.svh``:

- ``axl_pf``: request handshake stability (``a_req_stable``, here only), request op, source, tag
  range and line alignment, ``rsp_ready_o`` high, known valids, known event payload when valid,
  ``pmu_pf_issued_o`` high exactly in the cycles after a request handshake (``a_pmu_issued``, one
  assertion); parameter checks.
- ``axl_pf_evt``: arbiter grant one-hot, output stability, drop only with a full FIFO, known
  outputs.
- ``axl_pf_train``: budget kept (``free_q`` + depths = ``B``), no two entries of one page,
  pointer, stride and depth bounds of every entry (depth and ``need`` at most ``MaxDepth`` in
  use, ``need`` at least 1; a confirmed pointer ahead of ``last``, across the page for ``crossed``; ``crossed`` only on a
  confirmed ascending entry, and a ``done`` confirmed ascending entry has ``crossed``), no entry
  at or above ``pf_streams`` allocated, one-hot match, destination, donor and issue vectors,
  donor never the destination, no issue from a busy (written by U now or in the cycle before,
  by this unit's own record), held, invalid or ``done`` entry; cover
  points for allocation, replacement, confirmation of an ascending, a
  descending and a strided stream, page crossing (CONT, a CONT whose prefetch pointer had
  already crossed, and a prefetch pointer crossing into the page after), retraining, depth
  raise, donation, a shortfall and an M hold.
- ``axl_pf_depth``: no line moved from a donor without one, no donor left below its floor
  (``a_steal_floor``), ``need`` of a new or confirmed stream from ``MinDepth`` to ``MaxDepth``
  in use (``a_need_range``), the lines of free budget, destination and donor kept by every
  update, no depth above ``MaxDepth`` in use.
- ``axl_pf_issue``: budget (``a_budget``: while the unit is on, every busy slot at or above
  ``budget_i`` is detached; a new ``budget_i`` takes effect at the edge that starts its off
  cycle, and the slots above it are detached at that cycle's end; ``a_budget_in_use``: a new issue takes a slot below ``budget_i``), busy slots that
  are not detached equal to the lines in flight of the entries (``a_slot_count``), waiting slots
  busy and not detached, credits (``a_credit_bound``: ``out_q[k]`` at most ``NumMshr`` for every
  bank; an issue to bank ``k`` only under the credit rule; the sum of ``out_q`` equals the busy
  slots not waiting for a re-issue), the bank counted for a new issue equal to the crossbar hash
  of the issued line under ``hash_q`` (``a_issue_bank``), response tag in range and only for a
  busy slot that is not waiting (a slot is never freed twice), response source and op, no line
  issued more than ``1 + MaxReissue`` times (``a_reissue_bound``), no waiting slot while off,
  no line issued twice while in flight by one stream, no issue beyond the run-ahead
  (``a_issue_reach``: the issued line, as a whole line address less the demand line ``{page,
  last}``, is 1 to ``depth * |stride|`` lines ahead in the stream's direction, exactly 1 for a
  stream that is not confirmed), no issue from a ``done`` entry, no issue outside the stream's
  page or, for a confirmed ascending stream, the page after it, pages compared as whole numbers
  so that no issue wraps past the top of the address space (``a_issue_page``), the issuing
  entry's fields unchanged since the cycle before (``a_issue_fresh``: valid, confirmation,
  page, pointers, stride, depth, partition and hint), the window in use, ``hash_q`` and the
  partition enables unchanged since the cycle before at every issue (``a_issue_cfg``), every waiting
  slot released after an off cycle (``a_off_released``), no request into the window at the port
  (``a_no_spm``: ``req_o.addr`` at every handshake of ``req_valid_o`` and ``req_ready_i`` is outside
  ``spm_q``), no re-issue of a slot of a disabled partition, grant one-hot, known request.
- ``axl_pf_age``: oldest one-hot, an oldest exists among candidates, the oldest is a candidate.

What was run
------------

- ``make lint-units`` for ``axl_pf`` (Gateway), ``make lint-top`` on Gateway and Controller
  (Verilator and slang) and ``make lint-format``: clean.
- Unit tests ``unit/tb_axl_pf_gw``, ``tb_axl_pf_ctl``, ``tb_axl_pf_smoke``, seeds 1 and 2
  (``make BUILD=<b> <b>/test/unit/<tb>.<seed>.res``): pass, with the bench's page-end checks
  written for the run-ahead into the page after.
- Gateway top level (the suite's build): ``perf_prefetch_cross`` seeds 1 to 8, ``perf_prefetch``
  1, ``pf_table`` 1, ``random`` 1, ``pf_age`` 1 (prefetcher assertions on, no assertion
  failed): every run passes except ``perf_prefetch_cross`` 3, below 90% by the count of reads
  answered within 12 cycles that the test then used ("Measured results"). Controller and the
  smoke point were not run at the top level on the donor floor (``need``); on the RTL before
  it, Controller ``smoke`` 1 and ``perf_prefetch`` 1 passed (0 of 120 resident, no target
  there).
- Mutant row ``m24`` (``dv/scripts/mutants.sh dv/mutants/mutants.tsv <b>/mutants m24``): killed
  (on the RTL before the registered window and the slot rules; not run again).
- On this RTL (registered window and hash, issue block, slot rules of "Dropped prefetches", the
  CONT compare without an adder, the donor line on a set): ``make BUILD=<b>
  <b>/lint/unit/axl_pf.ok <b>/lint/controller/axl_l2c.ok <b>/lint/gateway/axl_l2c.ok
  <b>/lint/wrap/pf.ok lint-format``: clean. Unit tests ``tb_axl_pf_gw``, ``tb_axl_pf_ctl``,
  ``tb_axl_pf_smoke``, seeds 1 and 2: pass. Gateway ``perf_prefetch`` 1, ``perf_prefetch_cross``
  1 to 3, ``pf_age`` 1 and Controller ``pmu_events`` 1 (each ``make BUILD=<b>
  <b>/test/<cfg>/<test>.<seed>.res``, prefetcher assertions on, none failed): the figures of
  "Measured results" ("This RTL") again, read for read: ``perf_prefetch`` 444 of 480 resident
  (92.5%), ``perf_prefetch_cross`` 435, 436 and 427 of 480 answered within 12 cycles (90.6%,
  90.8%, 89.0%); ``pf_age`` and ``pmu_events`` pass. Seeds 4 to 8, ``pf_table`` and
  ``random`` were not run again. The unit tests have no case of a line dropped more than once,
  of a register change with a waiting slot, of a window change with a request at the port or of
  a stream in the last page, so those rules have been run only as far as the assertions saw them.
- New assertions shown to fail on a fault in a copy of the RTL (``tb_axl_pf_gw`` seed 1):
  ``a_no_spm`` (window compare removed from the eligibility), ``a_issue_fresh`` (the entry issued
  in the cycle before left among the candidates; ``a_issue_reach`` fires on it first and was
  removed in that copy), ``a_issue_bank`` (I1's bank hashed without ``hash_q``).
- Timing: "Synthesis" below. Figures of the prefetcher described here are in "Measured results"
  and "Synthesis", each with the make target that produced it; nothing else in this document has
  been measured.

Prefetch target analysis
------------------------

The target (the specification's prefetch target, among its performance targets on Gateway): with
eight concurrent ascending streams, at least 90% of demand reads hit after each stream's first
four lines. A read counts as a hit only when its line is resident.

Demand rate of the analysis
  Each of the eight streams reads one new line every ``T = 32`` cycles (eight lines per 32
  cycles in all, 0.25 lines or one 128-bit beat per cycle over the four ports), a 100-cycle
  memory; the suite's ``perf_prefetch`` uses this rate with streams of 64 lines (one page).

Latency of a prefetch
  From I2 to a resident line: spill register and crossbar (2), bank S1 to S4 (4), refill request
  and manager (about 4), memory (100), fill assembly and install (about 10), about 120 cycles;
  with the event path (about 14 cycles from a demand miss to the prefetch of its next line) the
  start depth uses ``PfLat = 160``.

Page crossing
  With ``T = 32`` a stream holds about ``PfLat / T`` = 5 lines in flight and a depth of 6 or
  more. Its run-ahead reaches the last line of the page when the demand is about ``depth``
  lines before it, and goes on into the page after (``crossed``); the demand's first event
  there (an in-flight hit or a hit on line 0 to 7) moves the stream by CONT with the pointer
  kept, so the first lines of every page are prefetched as early as any other. A stream held
  at its page end until its demand arrives in the page after would issue its next prefetch
  only after that event, and about ``PfLat / T`` lines of every page after the first would be
  demanded while still in flight.

Start of a stream
  Line 0 misses and allocates the stream, which issues line 1 at once. Line 1 is an in-flight
  hit ``T`` cycles later and confirms the stream with ``gap = T``: ``want = 1 + 160 / 32 = 6``
  lines at ``T = 32``. Lines 2 to 7 are issued then; line ``n`` is issued about ``T + 14``
  cycles after line 0 and resident about 120 cycles later, by the time the demand reaches it
  when ``n * T >= T + 134``: lines 2 to 5 are in flight when demanded, lines 6 and later
  resident. Each in-flight hit adds one line of depth, so the stream is ahead after its start.
  Counted against the target (lines 4 and up) are lines 4 and 5: about 2 of 60 lines per stream.

Why no line is skipped
  A line that a prefetch cannot bring in before its demand (lines 2 to 5 above) is still worth
  issuing. Left to its demand, it misses, takes an MSHR as well (one of the reserve's) and holds
  it for the whole miss latency from the demand on, while the prefetch, issued up to ``3 T``
  earlier, returns earlier and the demand merges into it (an in-flight hit, no second MSHR). And
  since responses stay in order within an ID (a stream reads under one ID), a demand miss also
  holds back the hits behind it: the miss of line 5 (demand at ``5 T`` = 160, data about 120
  cycles later) keeps the resident lines 6 to 8 beyond any hit latency. Issuing these lines
  costs prefetch credits, so the credit limit must hold the whole start (next entry).

Lines in flight at the start
  Under the crossbar's default hash the eight streams, all at the same line index, fall two on
  each bank. Until the first fills return (about 120 cycles after line 0), a bank holds two
  demand misses (line 0), two prefetches of line 1 and the ``2 * 6`` lines 2 to 7: 16 MSHRs,
  ``NumMshr``. A prefetch allocates only while more than ``pf_mshr_reserve`` MSHRs are free, so
  beside the two demand misses the prefetches can hold ``14 - pf_mshr_reserve`` of the 14 they
  need: with a reserve of 4, four lines per bank (the latest of the round-robin order, lines 6
  and 7) wait until the line-0 and line-1 MSHRs free, about 120 to 134 cycles after the start,
  and arrive after their demand at ``6 T`` and ``7 T``; with 2, two lines; with 1, one. The
  reset value of ``pf_mshr_reserve`` is ``NumMshr / 16``, at least 1 (1 on every shipped
  configuration): every bank keeps one MSHR that no prefetch takes, so a demand miss never waits
  for a prefetch's fill when the prefetches hold all the others; a demand miss that finds none
  free waits in the bank's wait table for the next MSHR, it never fails. In steady state a
  stream needs ``PfLat / T`` = 5 lines in flight, ten per bank, within the 15 credits.

Measured results
----------------

Streams that cross a page, Gateway, Verilator 5.052, the suite's build of ``make test`` (C++ at
``-O1``, coverage on), each run as ``make BUILD=<b> <b>/test/gateway/<test>.<seed>.res`` runs it
(seeds 4 and 5 of ``perf_prefetch_cross`` with ``dv/scripts/run_test.sh`` on the same binary,
as that rule does). "Without crossing" is the same test on a copy of the RTL in which a stream
stops at its page end and continues only after the demand's first event in the page after.
"Donor to one line" is the crossing RTL before the donor floor ("Depth and budget rules": a
donor gave lines down to ``MinDepth`` whatever its need); "This RTL" has the floor. Seeds 6 to
8 and the two ``perf_prefetch_cross`` columns of this RTL ran with ``dv/scripts/run_test.sh``
on one binary of ``<b>/test/gateway/obj``.

.. list-table::
   :header-rows: 1

   * - Test, seed
     - Without crossing
     - Donor to one line
     - This RTL
   * - ``perf_prefetch_cross`` 1 (hits: first R beat within 12 cycles of the AR, of 480)
     - 399, 83.1% (S3: 411 resident, 61 in flight, 8 misses)
     - 440, 91.7% (S3: 447 resident, 33 in flight, 0 misses)
     - 435, 90.6% (S3: 449, 31, 0)
   * - ``perf_prefetch_cross`` 2
     - 370, 77.1% (393, 79, 8)
     - 432, 90.0% (444, 35, 1)
     - 436, 90.8% (448, 31, 1)
   * - ``perf_prefetch_cross`` 3
     - 357, 74.4% (398, 74, 8)
     - 411, 85.6% (441, 39, 0)
     - 427, 89.0% (448, 32, 0)
   * - ``perf_prefetch_cross`` 4
     - not run
     - 441, 91.9% (449, 31, 0)
     - 441, 91.9% (450, 30, 0)
   * - ``perf_prefetch_cross`` 5
     - not run
     - 433, 90.2% (444, 36, 0)
     - 444, 92.5% (448, 32, 0)
   * - ``perf_prefetch_cross`` 6, 7, 8
     - not run
     - not run
     - 448, 93.3%; 436, 90.8%; 436, 90.8%
   * - ``perf_prefetch`` 1 (random start in the page; resident at S3, of 480)
     - 397, 82.7%
     - 443, 92.3%
     - 444, 92.5% (by latency, first beat within 18 cycles: 433, 90.2%)
   * - ``pf_table`` 1, 8 streams of 64 lines, random start (resident)
     - 76.9%
     - 89.0%
     - 92.1%
   * - ``pf_table`` 1, 8 page-aligned streams of 256 lines (three crossings each)
     - 86.4%
     - 97.8%
     - 97.8%
   * - ``pf_table`` 1, 8 streams of 256 lines, random start
     - 83.9%
     - 97.7%
     - 98.2%
   * - ``pf_table`` 1, 8 page-aligned streams of 64 lines at strides 2, 4, 8
     - 78.3%, 50.2%, 8.1%
     - 91.0%, 90.0%, 91.0%
     - 90.8%, 89.4%, 89.8%
   * - ``pf_table`` 1, 8 descending streams of 64 lines, random start (not followed across)
     - 70.6%
     - 68.5%
     - 80.2%

The ``perf_prefetch_cross`` rows count the reads whose first R beat came within 12 cycles of
the AR, which the test prints for information. Its figure counts the reads whose line was
resident at their AR handshake (the line's refill had ended at the DRAM model before it,
``test_plan.rst``): on this RTL seeds 1 to 8 give 449, 447, 447, 448, 447, 452, 442 and 445 of
480 (93.5, 93.1, 93.1, 93.3, 93.1, 94.2, 92.1 and 92.7%), within two reads of the S3 resident
counts (``make BUILD=<b> <b>/test/gateway/perf_prefetch_cross.<seed>.res`` for seeds 1 to 3,
``dv/scripts/run_test.sh`` on the same binary for 4 to 8). Every read not resident at its AR is
one of lines 4 to 11 of its stream (its start), on every seed.

A strided stream crosses a page every ``64 / stride`` lines, so it gains most. The prefetches
beyond the streams' ends show in the memory traffic: 577 refills for 513 demand lines in
``perf_prefetch_cross`` 3 (eight streams, up to ``depth`` lines each past their last line).

The rows below were measured on earlier RTL (page-aligned streams of one page, no crossing):

Top level, Verilator 5.052, ``perf_prefetch`` (eight streams of 64 lines on Gateway, four on the
smoke point, two on Controller, one line per 32 cycles per stream, 100-cycle memory, hint
normal, register fields at their reset values). A read counts as a hit when its first beat comes
within 18 cycles of its AR.

.. list-table::
   :header-rows: 1

   * - Case
     - Hits after the first four lines
   * - Gateway, the prefetcher without the page crossing (``pf_mshr_reserve`` reset 1): run
       ``gateway/perf_prefetch.1`` of ``make test`` on a copy of the repository (the suite's
       Verilator build, C++ compiled at ``-O0``, run by ``dv/scripts/run_test.sh`` as ``make
       test`` does)
     - 437 of 480, 91.0% (43 in flight by latency, 0 misses)
   * - Gateway, as above with ``pf_mshr_reserve`` = 2 (``NumMshr / 8``), on a copy
     - 423 of 480, 88.1% (57 in flight by latency, 0 misses)
   * - Gateway, a variant with the bank's ``pf_drop`` answer whose pointer starts the start
       depth less one lines ahead of the demand (the lead), reserve 4, on a copy of an earlier
       tree (predates the current RTL)
     - 407 of 480, 84.8% (51 in flight by latency, 22 misses)
   * - Gateway, the same variant without the lead (pointer at the line after the demand, as in
       the design described here), reserve 4, on a copy of an
       earlier tree (predates the current RTL)
     - 389 of 480, 81.0% (89 in flight, 2 misses)
   * - Smoke point, ``smoke/perf_prefetch.1``
     - 0 of 240 (3 in flight, 237 misses): beyond the MSHR capacity, see "Known limitations"
   * - Controller, ``controller/perf_prefetch.1``
     - 0 of 120 (120 misses): beyond the MSHR capacity

Where the lead variant loses its figure (the run with ``pf_drop``, from a trace of the
prefetcher's requests, answers and the banks' events, outside the suite): 34 of the 480
counted reads were not resident hits (lines 4 and 5 of every stream, which the lead left to
demand misses, and two to four lines between 8 and 14 of each stream, issued late while those
demand misses held the banks at their reserve); the other 39 reads counted in flight were
resident hits answered more than 18 cycles after their AR, queued behind the start's fills,
drops and demand misses in the banks. Without the lead and at the
reserve of 4, every bank stayed at its 12 credits from about 110 to 500 cycles after the
streams started ("Lines in flight at the start").

Synthesis
---------

``make BUILD=<b> synth-units SYNTH_UNITS=pf NUM_CORES=1 SYNTH_JOBS=1`` (Gateway, the stock
synthesis step with hierarchy flattened, then OpenSTA: setup at the slow corner, hold at the
fast corner, 2 ns clock; every port of the unit faces another unit and has the constraints'
1,000 ps input or output delay, ``req_valid_o``, ``req_o``, ``req_ready_i`` and ``rsp_ready_o``
1,400 ps; settings in ``synthesis.rst``):

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells, flops, area
     - Worst setup slack (path, logic levels)
     - Register to register
     - Hold
   * - before the registered window (the register fields ``spm_base`` and ``hash_mask`` read
       from ``csr_i`` in I1 and I2, the window compared again in I2 and per slot before the
       re-issue encoder, the issue bank hashed in I2, ``page - 1`` in the intake)
     - 43,314, 5,365, 5,813 um2
     - -514.8 ps (``csr_i[119]``, ``spm_base[22]``, into ``u_issue.inflight_q``, 22 levels);
       3,405 failing endpoints, all from input ports, TNS -636,876 ps; the intake
       (``evt_i[84]`` into ``u_evt.out_o``, 25 levels) -220.4 ps
     - +371.7 ps (``reserve_q`` into ``u_issue.inflight_q``, 25 levels)
     - +11.9 ps
   * - this RTL
     - 46,387, 5,698, 6,184 um2
     - +302.3 ps (``evt_i[43]`` into ``u_evt.out_o``: FIFO, arbiter and select, 15 levels); no
       failing endpoint; from ``csr_i`` the worst is +669.5 ps (into ``change_q``)
     - +633.3 ps (``reserve_q`` into ``u_issue.out_q``: credit, re-issue encoder, issue and
       count, 19 levels)
     - +11.9 ps

The flops added are mainly the registered window and hash, the window in use and the per-slot
block, detached and re-issue count bits; the intake's ``page - 1`` and its copy in U are gone.
The run with hierarchy
kept (``SYNTH_HIERARCHICAL = 1``) was not repeated on this RTL; on earlier RTL it showed the
training unit's update path (``u_train.u_valid_q`` into ``u_train.table_o``, 22 logic levels)
38 to 86 ps short of the cycle, which the flattened runs do not show ("Known limitations").

Known limitations
-----------------

- Streams that cross a page (``perf_prefetch_cross``): 92.1% to 94.2% of the reads resident at
  their AR on seeds 1 to 8, over the 90% target by 2.1 to 4.2 points ("Measured results"). The
  reads not resident are the streams' start: lines 4 to 11, more of them the later a stream
  starts (seed 3: stream 0 loses lines 4 and 5, stream 7 lines 4 to 10), since all eight streams
  confirm within about 30 cycles of each other and their first prefetches queue for the banks'
  credits and the two manager ports; lines 4 and 5 of every stream are not resident on every
  seed (no prefetch issued after the confirming event can make them resident in time). Counted
  by latency instead (first R beat within 12 cycles of the AR) the share is 88.9% to 93.3%:
  under bank contention resident hits are answered in 13 to 15 cycles.
- Page-aligned streams of one page (the earlier measurements below): the specification's 90%
  (Gateway, eight streams) is met with 0.9 points of margin: 91.0%
  (above), no read misses, 43 of the 480 counted reads answered 19 to 99 cycles after their AR.
  By the analysis above up to 16 of them are lines 4 and 5 of the eight streams, which no
  prefetch issued after the confirming event can make resident in time, and one line per bank
  at the start waits for an MSHR at the reserve of 1; the test's classification by latency does
  not tell the rest apart. A larger reserve loses the target (88.1% at 2). Only seed 1 was run.
- At the smoke point and on Controller the test's demand rate needs more MSHR time than the
  configuration has (16 lines in flight for four streams against 16 MSHRs on two banks; 8 lines
  for two streams against 4 MSHRs): demand misses hold the MSHRs and prefetches find few free.

- A descending stream stops at its page's first line and trains again in the page below (two
  demand lines, then the start depth); an ascending stream that is not confirmed stops at its
  page end.
- An ascending stream's run-ahead into the page after is lost when the demand's first event in
  that page is dropped at a full intake FIFO and the next one is beyond the first ``MaxStride``
  lines (no CONT): the demand then trains a new stream there, which may prefetch lines that the
  old entry has in flight (the bank answers such a prefetch at once, from the MSHR or the
  line), and the old entry issues nothing more.
- A stream whose demand ends in its page, or whose next virtual page is elsewhere in physical
  memory, has prefetched up to ``depth`` lines of the page after for nothing.
- Events dropped at a full intake FIFO are lost; a lost PF_HIT or INFLIGHT_HIT delays a stream's
  demand pointer by one event.
- The credit rule's second condition reads the bank's free count, which does not yet show
  prefetches on their way; such a prefetch may be dropped and is then issued again.
- Timing at 500 MHz was measured only by the flattened unit synthesis above (no layout): +302.3
  ps worst setup slack with the 1,000 ps port delays, +633.3 ps register to register. With
  hierarchy kept, on earlier RTL, the update path of the training unit (``u_train.u_valid_q``
  into ``u_train.table_o``, 22 logic levels) missed the cycle by 38 to 86 ps; not run on this
  RTL. The longest paths: from the event ports, the intake FIFO's fall-through, the arbiter and
  the select; register to register, the credit compare, the re-issue encoder and the issue
  decision into the counts; in M, the 28-bit page compares of 16 entries and the destination
  select; in U, the 16-way select of the entry, the start-depth thermometer and the write
  select.
- A line whose prefetch the bank drops ``1 + MaxReissue`` times is abandoned: under a long MSHR
  shortage its demand then misses. In the runs above the figures did not change.
- A new scratchpad window waits for the request register to empty before it is used (nothing
  is issued meanwhile), so with ``req_ready_i`` held low the old window stays in use.
