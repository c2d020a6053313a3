Axial-L2C registers
===================

The register block ``axl_regs`` is an APB4 subordinate with a 4 KiB window (``PADDR[11:0]``) of
32-bit registers at fixed offsets, the same in every configuration. This document is the register
map, the access rules and errors, the software sequences and the timing of an access. The register
tables below are generated from the SystemRDL description ``rtl/regs/axl_l2c_regs.rdl``, as are
the C header ``sw/axl_l2c_regs.h``, the IP-XACT file ``rtl/regs/axl_l2c_regs.xml`` and the
offset package ``rtl/regs/axl_regs_map_pkg.sv`` (``make regs-gen``; ``make lint`` fails when a
committed output differs from a fresh generation). The access rules, errors and sequences are
written here by hand; the register block RTL is written by hand against both. The tests of the
register block are written from this document.

.. contents::
   :local:

Clocks, resets and access timing
--------------------------------

The APB side runs on ``pclk_i``; the registers themselves are in the ``clk_i`` domain, so every
control bit reaches the units, and every status bit is sampled, in ``clk_i``. An access crosses to
``clk_i`` through one ``axl_cdc_handshake`` (request: ``PWRITE``, ``PADDR``, ``PWDATA``,
``PSTRB``) and back through a second one (response: ``PRDATA``, ``PSLVERR``). One access is in
flight at a time; ``PREADY`` is low until the response has come back, and ``PREADY``, ``PRDATA``
and ``PSLVERR`` come from flops in the ``pclk_i`` domain.

Resets
  ``presetn_i`` is synchronized for deassertion inside ``axl_regs`` by an ``axl_rst_sync`` on
  ``pclk_i``, once: the top level passes the pin straight through. ``rst_ni`` is expected
  already synchronized to ``clk_i`` by the top level, which does so once for every core-domain
  unit. The two resets are asserted together; resetting one domain alone while an access is in
  flight may lose that access, and never hands its response to a later access:

  * Every request carries a one-bit tag, the inverse of the tag of the request before; the
    register file returns it with the response. The APB side takes a response as the answer of
    its access (``PREADY``) only when the tag matches the access in flight, and drops any other
    response at once (no access outstanding, or the tag of another access). Responses come back
    in request order: one access executes at a time in ``clk_i``.
  * After ``presetn_i`` (the tag register resets to 0), the APB side waits three ``pclk_i``
    cycles, so that the request crossing's acknowledge synchronizer shows the core side's real
    level, then sends one read of ``ID`` (no side effect) with tag 1 and drops every response
    until one with tag 1 has come back; only then does it take APB accesses (``PREADY`` stays low
    meanwhile: about one access latency after reset). The access abandoned by the reset, if its
    response still comes, is either tag 0 (dropped while waiting) or tag 1 (it ends the wait,
    and the read's own response, tag 1, is dropped ahead of the first APB access, tag 0).
  * ``rst_ni`` alone under an access: the access completes (``PREADY`` with its response; if the
    request crossing still held the request when the core side was reset, the register file
    executes it again after the reset, and the second response carries the same tag and is
    dropped), or it is lost and ``PREADY`` stays low until ``presetn_i`` is asserted; there is no
    time-out. The APB requester recovers a stalled bus with ``presetn_i``. The core-domain
    registers have their reset values afterwards.
  * The crossings themselves tolerate a reset of one side only when that reset (after its
    synchronizer) lasts longer than the other side's synchronizer, so that the other side sees
    the request or acknowledge level fall; a shorter pulse may lose the read of ``ID`` and leave
    ``PREADY`` low until the next ``presetn_i``.

Clock ratio
  The four-phase handshake crossing works for any ratio between ``clk_i`` and ``pclk_i``, faster,
  equal or slower, and for unrelated clocks; nothing in the register block assumes a ratio. The
  reference flow runs ``clk_i`` at 500 MHz and ``pclk_i`` at 100 MHz.

Access latency
  From the setup phase to ``PREADY``: one ``pclk_i`` cycle to offer the request, the request
  synchronizer (two ``clk_i`` edges plus up to one for phase), one ``clk_i`` cycle to execute the
  access in the register file, one ``clk_i`` cycle to load the response crossing, the response
  synchronizer (two ``pclk_i`` edges plus up to one for phase) and one ``pclk_i`` cycle to
  register ``PREADY``: about 4 ``pclk_i`` cycles plus 5 ``clk_i`` cycles. Measured by the unit
  test of the register block (``dv/unit/regs/tb_axl_regs.sv``, seeds 1 to 3, with the
  ``axl_cdc_handshake`` cells of the design), counting every cycle with ``PSEL`` high (setup
  phase included):

  .. list-table::
     :header-rows: 1

     * - ``clk_i`` : ``pclk_i``
       - Cycles per transfer
       - Back-to-back transfers
     * - 5 : 1 (500 / 100 MHz)
       - 5 (``PREADY`` in the fifth cycle: three wait states)
       - 6 per transfer (the request crossing finishes its return-to-zero phase)
     * - 3.5 : 1
       - 6
       - 6
     * - 1 : 1.4 (``clk_i`` slower, unrelated)
       - 10 to 12
       - 11 to 14

  The ``clk_i`` cycles of execution are fixed by the register block, the rest by the crossing.
  Other ratios have not been measured. The figures were measured on an earlier register block
  with the same crossings and the same one-cycle execution and response register; they have not
  been measured again on the register block described here.

Register changes take effect on ``csr_o`` one ``clk_i`` cycle after the register file executes
the write, before ``PREADY`` is returned. A read that follows a write therefore sees the written
value, and the units see it before software can issue its next access.

Synthesis timing
  ``make synth-units SYNTH_UNITS=regs`` (stock flow synthesis, slang front end, then OpenSTA at
  the ASAP7 slow corner before placement, ``clk_i`` at 2 ns, ``pclk_i`` at 10 ns; setup of
  ``synthesis.rst``), on the Gateway register block of map 2.0: 14,876 cells, 2,071 flops,
  worst setup slack +847.3 ps (an error strobe ``err_valid_i`` into the ``ERR_LOST`` counter,
  12 of 15 logic levels), register to register +994.1 ps, hold +30.8 ps. Placement, routing and
  the fast corner have not been run for this unit.

Access rules and errors
-----------------------

- Every register is 32 bits at a word-aligned offset. ``PSTRB`` selects the bytes written: the
  register's new value is its read value with the written bytes replaced, and every check below
  uses that new value. A write-one-to-clear field clears where a written byte has a one.
- Reserved bits (not listed in the tables) read as zero and ignore writes. Software writes them
  as zero. Offsets not in the map answer ``PSLVERR``.
- Fields of a width the configuration does not have read as zero and ignore writes: way bits at or
  above ``NumWays``, ``PORT_WEIGHT`` fields and ``PORT_USERn`` of absent ports, ``PART_WAYSn``
  and ``PMU_OCCn`` of partitions at or above ``NumParts``, ``PF_CTRL.PART_ENABLE`` bits at or above ``NumParts``,
  ``ERR_CE_COUNTk`` of banks at or above ``NumBanks``, ``HASH_MASK1`` with fewer than four banks
  and both hash masks with one bank.
- ``PPROT`` is not checked. ``PSTRB`` is zero on reads (APB4 rule).
- A failing access (``PSLVERR`` high) changes no state and returns ``PRDATA = 0``. A write
  returns ``PRDATA = 0``.

``PSLVERR`` is returned for:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Access
     - Condition
   * - any
     - ``PADDR[11:0]`` is not the offset of a register in the map, or ``PADDR[1:0]`` is not zero
   * - write
     - to a register without a writable field: ``ID``, ``VERSION``, ``CONFIG0``, ``CONFIG1``,
       ``MNT_STATUS``, ``ERR_ADDR_LO``, ``ERR_ADDR_HI``, ``ERR_MISC``, ``PMUn_CNT_LO``,
       ``PMUn_CNT_HI``, ``PMU_OCCn``
   * - write ``SCRUB_INTERVAL``
     - ``INTERVAL`` = 0
   * - write ``PF_CTRL``
     - ``STREAMS`` = 0 or above ``NumStreams``; ``MSHR_RESERVE`` >= ``NumMshr``
   * - write ``PF_DEPTH``
     - ``MAX_DEPTH`` or ``BUDGET`` = 0 or above ``PfBudget``
   * - write ``PART_WAYSn``, ``n < NumParts``
     - the new mask (configuration ways only) is zero, or shares a way with ``SPM_WAYS``
   * - write ``SPM_WAYS``
     - the new mask shares a way with any ``PART_WAYSn``; or ``MNT_STATUS.QUEUE_FULL``; or
       ``MNT_STATUS.DRAIN_BUSY`` (a partition drain or a scratchpad drain is in progress)
   * - write ``SPM_BASE_LO``, ``SPM_BASE_HI``
     - ``SPM_WAYS`` is not zero, or ``MNT_STATUS.SPM_DRAIN``
   * - write ``MNT_CMD``
     - ``OP`` = 3; or ``SCOPE`` = 6 or 7; or ``GO`` = 1 while ``MNT_STATUS.QUEUE_FULL``; or
       ``GO`` = 1 with ``SCOPE`` = 0 (range) and the end address below the start address; or
       ``GO`` = 1 with ``SCOPE`` = 4 (way mask) and ``MNT_WAYS`` = 0
   * - write ``MNT_SETWAY``
     - ``WAY`` >= ``NumWays``, ``BANK`` >= ``NumBanks`` or ``SET`` >= sets per bank
   * - write ``MNT_PART``
     - ``PART`` >= ``NumParts``
   * - write ``INJ_CTRL`` with ``ARM`` = 1
     - ``INJ_STATUS.PENDING``; or ``BANK`` >= ``NumBanks``; or ``BITPOS`` above 71 (70 with
       ``DBL``)
   * - write ``INJ_SETWAY``
     - ``WAY`` >= ``NumWays`` or ``SET`` >= sets per bank

The way-mask checks keep two invariants at all times, which the replacement logic relies on: every
partition below ``NumParts`` has at least one way, and no partition may allocate into a
scratchpad way (neither one in effect nor one being drained).

Register map
------------

Access types: RO read-only; RW read-write; W1C write one to clear; WO write-only (reads as zero);
WC any write clears (whatever ``PSTRB``). "Reset" gives the value or, for values that depend on
the configuration, the rule. Offsets by function:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Offsets
     - Registers
   * - 0x000 - 0x00C
     - ``ID``, ``VERSION``, ``CONFIG0``, ``CONFIG1``
   * - 0x010 - 0x038
     - ``CTRL``, ``SCRUB_INTERVAL``, ``HASH_MASK0/1``, ``PORT_WEIGHT``, ``SPM_WAYS``,
       ``SPM_BASE_LO/HI``, ``PF_CTRL`` (0x030), ``PF_DEPTH`` (0x034), ``WB_ATTR`` (0x038)
   * - 0x040 - 0x05C
     - ``PART_WAYS0`` to ``PART_WAYS7``
   * - 0x060 - 0x06C
     - ``PORT_USER0`` to ``PORT_USER3``: per-port default partition and prefetch hint
   * - 0x080 - 0x0A4
     - ``MNT_CMD``, ``MNT_ADDR_LO/HI``, ``MNT_ADDR_END_LO/HI``, ``MNT_SETWAY``, ``MNT_PART``,
       ``MNT_STATUS`` (0x09C), ``MNT_WAYS`` (0x0A0), ``MNT_RESULT`` (0x0A4)
   * - 0x0C0 - 0x0EC
     - ``ERR_STATUS``, ``ERR_ADDR_LO/HI``, ``ERR_MISC`` (0x0CC), ``ERR_LOST`` (0x0D0),
       ``ERR_CE_THRESH`` (0x0D4), ``ERR_CE_COUNT0`` to ``3`` (0x0E0 - 0x0EC)
   * - 0x100 - 0x104
     - ``IRQ_STATUS``, ``IRQ_ENABLE``
   * - 0x140 - 0x148
     - ``INJ_CTRL``, ``INJ_SETWAY``, ``INJ_STATUS``
   * - 0x200 - 0x31C
     - ``PMU_CTRL``, ``PMU_OVF``; ``PMUn_EVTSEL``, ``PMUn_CNT_LO``, ``PMUn_CNT_HI`` at
       0x280 + 0x10 n (n = 0..7); ``PMU_OCCn`` at 0x300 + 4 n (n = 0..7)

``VERSION`` reads major version 1, minor 0 (release 1.0: 0x0001_0000); software checks the major
version before it uses the map below.

.. include:: registers_map.inc

Field notes
~~~~~~~~~~~

``SPM_BASE`` reset
  The top of the 40-bit address space: ``2^40 - CacheBytes`` (Gateway ``SPM_BASE_LO`` =
  0xFFF0_0000, Controller 0xFFFF_C000; ``SPM_BASE_HI`` = 0xFF). The window is decoded whenever it
  exists; with ``SPM_WAYS`` = 0 every access to it gets DECERR (architecture, "Scratchpad
  window"), so the reset value keeps it away from memory. Move it only while ``SPM_WAYS`` = 0 (the
  hardware enforces this) and while no traffic targets the old, intermediate or new window: the
  two halves are written by separate accesses.

``HASH_MASKn``
  Change only while the cache holds no valid line (after a whole-cache clean and invalidate);
  otherwise the behaviour is undefined (architecture, "Bank hash"). Not checked by hardware.

``PF_CTRL``, ``PF_DEPTH``, ``WB_ATTR``
  Copied to ``csr_o`` one cycle after the write. Reset values: every partition enabled,
  ``NumStreams`` streams, ``NumMshr / 16`` (at least 1) reserved MSHRs (the prefetcher document,
  "Lines in flight at the start"), depth and budget ``PfBudget``, write-back QoS 0 and PROT 0.
  The prefetcher
  applies a change of streams, depth or budget to new stream allocations and depth changes; the
  prefetcher document gives how lines already in flight are treated.

``MNT_CMD`` scopes
  4 (way mask): every set of every bank in the ways of ``MNT_WAYS``. 5 (barrier, ``SYNC``):
  completes when every write-back accepted by any bank before it has been acknowledged by memory;
  ``OP`` is ignored (write 0). Commands complete in the order they were issued.

``MNT_RESULT``
  Every completion updates ``RESP`` and ``HW`` from the engine's ``axl_mnt_status_t``. A
  completion with ``RESP`` other than OKAY while ``ERR`` = 0 sets ``ERR``, records ``ERR_RESP`` and
  ``ERR_INDEX`` (the completion number, the value ``DONE_COUNT`` takes with it) and raises
  ``IRQ_STATUS.MNT_ERR``. Later failures raise ``MNT_ERR`` but keep the first record until
  software writes ``ERR`` = 1. Command k issued after reset (hardware drain commands included,
  counting from 1) completes as number k modulo 2^16.

Error record queue
  Each bank reports at most one ``axl_err_rec_t`` per cycle. The register block queues up to four
  records in arrival order; records of one cycle enter in bank order. ``ERR_STATUS``,
  ``ERR_ADDR_LO/HI`` and ``ERR_MISC`` show the oldest record (the head) while ``V`` = 1 and do not
  change until it is released by writing ``V`` = 1; the next record then becomes the head in the
  next cycle. A record that finds the queue full is lost: ``ERR_LOST`` counts it, the newest
  queued record gets ``OF``, and ``IRQ_STATUS.ERR_OVF`` is raised. ``OF`` is also set when the
  bank flagged ``ovf`` (records of that bank were lost before this one). ``BANK`` is the index of
  the reporting bank interface. The line address is the bank's ``line`` field: the line address
  when known; for a tag error found before the address is known, the set index in the low bits.
  Every record, queued or lost, raises ``IRQ_STATUS.ERR_CORR`` (kinds 0 and 2) or ``ERR_UNCORR``
  (every other kind). The fields of a released record are not kept.
  Depth: four records on every configuration (``axl_regs_pkg::ErrQueueDepth``). Four is this
  map's minimum: software handles a record per interrupt, and the queue must hold the records
  that one access can raise across the banks (one per bank, four banks) while the handler
  releases the head. Controller's single bank would need fewer, but the depth is what software
  and the tests see (``ERR_LOST``, ``OF``), so it is not derived smaller
  (``known_issues.rst``).

Corrected-error counters
  ``ERR_CE_COUNTk`` counts the corrected records (kinds 0 and 2) of bank ``k``, queued or lost,
  saturating at 0xFFFF. When a count changes to the value of ``ERR_CE_THRESH`` (not 0),
  ``IRQ_STATUS.CE_THRESH`` is raised once; software clears the count (any write) to re-arm the
  threshold for that bank. A record arriving in the cycle of the clear counts from zero.

Interrupts
  ``irq_err_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` over ``ERR_CORR``, ``ERR_UNCORR``,
  ``CE_THRESH``, ``ERR_OVF`` and ``INJ_DONE``; ``irq_maint_o`` over ``MNT_DONE``, ``DRAIN_DONE``
  and ``MNT_ERR``; registered: levels in the ``clk_i`` domain, one cycle after the status or
  enable changes. An event in the same cycle as a clear of its bit leaves the bit set.

Error injection
  A successful write of ``INJ_CTRL`` with ``ARM`` = 1 drives one cycle of ``inj_o.valid`` with
  the fields as written and ``INJ_SETWAY``, and sets ``INJ_STATUS.PENDING``. The named bank flips
  the codeword bits on its next write of the data (tag) array that a later read or scrub finds,
  or with ``AT_SETWAY`` on the next such write of that set and way, and answers ``inj_done``:
  ``PENDING`` clears, ``DONE`` and ``IRQ_STATUS.INJ_DONE`` are set. For the tag array that is a
  write that leaves the way holding a valid line (a line's install after a miss, the dirty bit
  set by a write hit, a clean); an invalidation, and the invalidation of a victim way by a miss,
  do not fire it. For the data array it is a line's install or the write of a line's merged
  data into the array, not one that a newer write of the same line replaces before any read
  (the bank document, "Errors", lists them). An injection whose write never comes stays pending until
  reset (a new ``ARM`` fails meanwhile). The flipped bits are found by the next read or scrub of
  that codeword and reported as an error record like any other.

Performance counters
  Eight counters of 48 bits. While ``PMU_CTRL.ENABLE`` = 1, counter n adds each cycle the number
  of banks whose ``pmu_evt`` has the event of ``PMUn_EVTSEL.EVENT`` and, for the request events
  (2 to 7, 12, 13), whose ``ev_src`` bit is set in ``SRC_MASK`` and ``ev_part`` bit in
  ``PART_MASK``; event 16 adds the prefetcher's ``pmu_pf_issued`` strobe, event 1 adds one. The
  events pass two register stages before the counters: a change of ``EVTSEL`` applies to the
  events of the write's ``clk_i`` cycle on, a change of ``ENABLE`` or a ``RESET`` to the events
  of the cycle before it on; a counter shows an event three cycles after the bank drives it. A counter that wraps sets its
  ``PMU_OVF`` bit. ``PMU_CTRL.RESET`` clears the counters and ``PMU_OVF``. Reading
  ``PMUn_CNT_LO`` latches bits [47:32] of the same counter at the same instant into one shadow
  register, which every ``PMUn_CNT_HI`` returns: read LO, then HI, with nothing between.
  Count and width: eight counters of 48 bits on every configuration (``axl_pkg::PmuCounters``,
  ``axl_regs_pkg::PmuCntW``). Eight counter slots are fixed in the map (``PMUn_*`` at 0x280 +
  0x10 n, ``PMU_OVF`` bits 7:0), and 48 bits do not wrap within a day at 500 MHz with four banks
  counting: that is this map's minimum, so no configuration has fewer (``known_issues.rst``).

Partition occupancy
  ``PMU_OCCn`` counts the resident lines of partition n over all banks (installs ``occ_inc``
  minus departures ``occ_dec``), as a cache storage usage monitor. It is not gated by
  ``PMU_CTRL`` and not cleared by ``PMU_CTRL.RESET``; it lags the banks by two cycles.

Partition drain
  A successful write to ``PART_WAYSn`` with ``n < NumParts`` sets ``DRAIN_BUSY`` (a write to a
  ``PART_WAYSn`` the configuration does not have changes nothing). It clears once every bank has
  reported ``idle_i`` (no request, MSHR, write-back or merge-buffer entry in flight) at least
  once, counted from the fourth ``clk_i`` cycle after the cycle that executes the write; the four
  cycles cover the units' registered copies of ``csr_o``. After that no line allocation chosen
  under the old masks is still in flight. Under sustained traffic a bank may stay busy, and
  ``DRAIN_BUSY`` with it.

Scratchpad drain (hardware)
  A successful write of ``SPM_WAYS`` with new mask N over the old mask O reads back N at once.
  Ways leaving the scratchpad (``O & ~N``) leave the split in effect (``csr_o.spm_ways``) at once.
  Ways entering it (``E = N & ~O``) enter the split in effect only when they are empty: if E is
  not zero, the register block issues a clean and invalidate by way mask of E
  (``AXL_MNT_BY_WAYS``) into the maintenance queue, as if software had written ``MNT_CMD``
  (``QUEUE_FULL`` until the engine takes it; it counts in ``DONE_COUNT`` and raises
  ``MNT_DONE``); it runs beside live traffic and other commands. Lines held in E stay valid and
  are hit by their owners until the walk reaches them. When that command completes,
  ``csr_o.spm_ways`` becomes N. Four cycles later (the units' registered copies) ``SPM_DRAIN``
  clears and ``IRQ_STATUS.DRAIN_DONE`` is raised; a write with E = 0 ends the same way four
  cycles after the write. ``SPM_DRAIN`` is part of ``DRAIN_BUSY``. While ``SPM_DRAIN`` is set,
  scratchpad slots of ways in E answer DECERR, and writes of ``SPM_WAYS``, ``SPM_BASE_*`` fail. If
  a write-back of the drain fails, the command completes with that error (``MNT_RESULT``,
  ``MNT_ERR``) and the ways still enter the scratchpad. Slot k of the window is the k-th
  scratchpad way counting from way 0, so a way entering or leaving below a way that stays changes
  that way's slot number: software does not access the window while the split changes.

Software sequences
------------------

Addresses are offsets from the register block's base. "Poll" means read until the condition
holds, with a time-out chosen by software. ``sw/axl_l2c.c`` implements these sequences;
``sw/axl_l2c_err_example.c`` is an error interrupt handler built on it.

Initialization
~~~~~~~~~~~~~~

1. Read ``ID``; it must be 0x4158_4C32. Read ``VERSION``; the major version must be 1.
2. Read ``CONFIG0`` and ``CONFIG1`` for the geometry (banks, ways, sets per bank, partitions).
3. Optionally program ``HASH_MASK0/1`` (only now, while the cache is empty after reset),
   ``PORT_WEIGHT``, ``PART_WAYSn``, ``CTRL``, ``SCRUB_INTERVAL``, ``PF_CTRL``, ``PF_DEPTH``,
   ``WB_ATTR`` and ``ERR_CE_THRESH``.
4. Write ``IRQ_STATUS`` = 0xFF, ``ERR_LOST`` and every ``ERR_CE_COUNTk`` (any value) to start from
   clean status; write ``IRQ_ENABLE`` (for example 0x76: uncorrectable errors, maintenance
   completion and errors, threshold and overflow).

Per-port default partition and prefetch hint
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A requester that cannot drive ``AxUSER`` (a DMA engine whose port ties it off) gets its
partition and prefetch hint from ``PORT_USERn`` of its port ``n``: with ``EN`` = 1 every AR and
AW accepted on that port uses ``PART`` as its partition ID and ``HINT`` as its prefetch hint
(the encodings of ``AxUSER[2:0]`` and ``AxUSER[4:3]``, architecture, "AxUSER"), whatever its
``AxUSER``; with ``EN`` = 0 (reset) ``AxUSER`` is used. A ``PART`` at or above ``NumParts``
counts as partition 0, as in ``AxUSER``. The new value applies to requests accepted from the
second ``clk_i`` cycle after the cycle that executes the write; software changes it while the
port is idle, since a burst being split may otherwise see both values.

Partition change
~~~~~~~~~~~~~~~~

Write ``PART_WAYSn`` with the new mask. The mask must be non-zero and must not contain a
scratchpad way. Lines a partition allocated in ways it loses stay valid and are hit by their
owners until replaced, so no clean is needed when ways only move between partitions. The write
sets ``DRAIN_BUSY``; software that needs to know that every allocation now follows the new masks
polls ``MNT_STATUS.DRAIN_BUSY`` = 0.

Scratchpad split
~~~~~~~~~~~~~~~~

To move the ways in mask ``W`` from the cache to the scratchpad:

1. Stop accessing the scratchpad window.
2. For every partition ``n < NumParts``, write ``PART_WAYSn`` = ``PART_WAYSn & ~W``. Each mask must
   keep at least one way, so ``W`` cannot take every way.
3. Poll ``MNT_STATUS.DRAIN_BUSY`` = 0: every miss that chose a victim in ``W`` under the old masks
   has completed.
4. Poll ``MNT_STATUS.QUEUE_FULL`` = 0 and write ``SPM_WAYS`` = ``SPM_WAYS | W``. The hardware
   cleans and invalidates the ways of ``W`` beside live traffic (see "Scratchpad drain").
5. Wait for ``IRQ_STATUS.DRAIN_DONE`` (with ``IRQ_ENABLE.DRAIN_DONE`` set, ``irq_maint_o``) or
   poll ``DRAIN_BUSY`` = 0; check ``MNT_RESULT`` if the write-backs must have succeeded. The new
   slots may be used from then on.

To return ways ``W`` from the scratchpad to the cache: stop using the window, poll
``QUEUE_FULL`` = 0, write ``SPM_WAYS`` = ``SPM_WAYS & ~W``, wait for ``DRAIN_DONE`` (or poll
``DRAIN_BUSY`` = 0), then add ``W`` to the partition masks. The scratchpad content of those ways
is lost; their tags are invalid, so the cache sees them as empty.

Software of map version 1.0 that cleans the ways itself by set and way before it writes
``SPM_WAYS`` and then polls ``DRAIN_BUSY`` = 0 still works; the hardware drain then finds the
ways already empty.

Maintenance command and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. Write the operands the scope needs: ``MNT_ADDR_LO/HI`` and ``MNT_ADDR_END_LO/HI`` (range, start
   and inclusive end, line granular); ``MNT_SETWAY`` (set and way); ``MNT_PART`` (partition);
   ``MNT_WAYS`` (way mask).
2. Read ``MNT_STATUS``; note ``DONE_COUNT``; poll until ``QUEUE_FULL`` = 0.
3. Write ``MNT_CMD`` with ``GO`` = 1 and the ``OP`` and ``SCOPE`` of the command. The register
   block holds the command until the engine's queue takes it (``QUEUE_FULL`` meanwhile), so
   several commands may be issued in a row, each after ``QUEUE_FULL`` reads 0.
4. Completion: ``DONE_COUNT`` has advanced by the number of commands issued, or ``BUSY`` = 0
   (all commands done). With ``IRQ_ENABLE.MNT_DONE`` set, ``irq_maint_o`` rises at each
   completion; the handler writes ``IRQ_STATUS`` = 0x4 and reads ``DONE_COUNT``.
5. Status: ``MNT_RESULT.ERR`` = 0 means every command since the last clear completed OKAY;
   otherwise ``ERR_INDEX`` names the first failing one. Write ``MNT_RESULT`` = 0x100 to clear.

Error handling
~~~~~~~~~~~~~~

1. On ``irq_err_o``, write ``IRQ_STATUS`` with the error bits that are set (``ERR_CORR``,
   ``ERR_UNCORR``, ``CE_THRESH``, ``ERR_OVF``, ``INJ_DONE``) first. A record that arrives after
   this write raises its bit again, so no event is lost between the clear and the reads below.
2. Read ``ERR_STATUS``. While ``V`` = 1: read ``ERR_ADDR_LO``, ``ERR_ADDR_HI`` and ``ERR_MISC``
   (stable while ``V`` = 1), handle the record (``UE`` = 1: the line is poisoned until
   invalidated or replaced by a full-line write), write ``ERR_STATUS`` = 0x1 to release it, and read ``ERR_STATUS`` again.
3. ``OF`` = 1 or ``IRQ_STATUS.ERR_OVF``: records were lost; read and clear ``ERR_LOST``.
4. ``CE_THRESH``: read the ``ERR_CE_COUNTk``; write the one that reached the threshold to clear it
   and re-arm.

Releasing the record before clearing the interrupt status (the order of map version 1.0 drivers)
loses the interrupt of a record that arrives between the two writes.

Error injection
~~~~~~~~~~~~~~~

1. Poll ``INJ_STATUS.PENDING`` = 0. For an injection at a set and way, write ``INJ_SETWAY``.
2. Write ``INJ_CTRL`` with ``ARM`` = 1 and ``TAG``, ``DBL``, ``AT_SETWAY``, ``BANK``, ``WORD``,
   ``BITPOS``.
3. Make the bank write the array (for example a write to a line of that bank), poll
   ``INJ_STATUS.DONE`` = 1 (or wait for ``INJ_DONE``), write ``INJ_STATUS`` = 0x2.
4. Read the line (or let the scrubber reach it): the error is reported through the queue.

Performance monitor
~~~~~~~~~~~~~~~~~~~

1. Write ``PMU_CTRL`` = 0 (stop), program ``PMUn_EVTSEL``, write ``PMU_CTRL`` = 0x3 (clear and
   start; the clear takes effect in the same cycle as the enable).
2. Run the workload; write ``PMU_CTRL`` = 0 to stop.
3. For each counter read ``PMUn_CNT_LO`` then ``PMUn_CNT_HI``; check ``PMU_OVF``.

Implementation
--------------

The register block is hand-written SystemVerilog in ``rtl/regs/``; its register offsets and
field positions come from the generated ``axl_regs_map_pkg`` and are checked at elaboration
against the records of ``axl_pkg`` (``AXL_ELAB_CHECK``), so that the RTL, the C header and this
document cannot drift apart.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``axl_regs``
     - Top: presetn synchronizer, APB subordinate, the two ``axl_cdc_handshake`` crossings, the
       register file.
   * - ``axl_regs_apb``
     - APB4 protocol in the ``pclk_i`` domain: access tag, read of ``ID`` after reset, drop of
       responses that are not the answer of the access in flight ("Resets").
   * - ``axl_regs_file``
     - Executes one access per request: builds the access record (word index, data, byte mask),
       collects the answers of the five function modules (selected, read value, read-only,
       refused) into ``PSLVERR`` and ``PRDATA``, gives the write enable back to the modules,
       holds the response; ``IRQ_STATUS``, ``IRQ_ENABLE`` and the interrupt flops.
   * - ``axl_regs_cfg``
     - ``ID`` to ``CONFIG1``, ``CTRL``, ``SCRUB_INTERVAL``, hash masks, port weights,
       ``SPM_BASE``, ``PF_CTRL``, ``PF_DEPTH``, ``WB_ATTR``, ``PART_WAYSn``; every ``csr_o``
       field but ``spm_ways``.
   * - ``axl_regs_mnt``
     - Maintenance operands, the command holding register (one command, ahead of the engine's
       four-command queue), completion count and ``MNT_RESULT``, ``SPM_WAYS`` with the
       scratchpad drain state machine (idle, command held, command running, settle) and the
       partition drain (one flag per bank).
   * - ``axl_regs_errlog``
     - Error record queue (four entries, head and count pointers, up to ``NumBanks`` records
       written per cycle at the tail in bank order), ``ERR_LOST``, ``ERR_CE_COUNTk``,
       ``ERR_CE_THRESH``.
   * - ``axl_regs_inj``
     - ``INJ_*`` and the registered ``inj_o`` strobe.
   * - ``axl_regs_pmu``
     - Eight 48-bit counters behind two register stages (event inputs; per-counter count of the
       selected, filtered events over the banks), the read shadow of the high halves, and the
       eight occupancy counts.

Timing
  Every output to the units (``csr_o``, ``mnt_cmd_o``, ``inj_o``, the interrupts) comes from a
  flop. The longest ``clk_i`` path is the access itself: from the request crossing's output
  register through the word decode, the read multiplexer of the addressed module (``PMUn_CNT_LO``
  is an 8:1 of 32 bits), the merged write value, the reserved-value compares, the OR of the five
  answers and the write enable into the register loads, all within one cycle, as before the
  split. Inside the performance monitor a counter step is a 24-bit add and a selected 24-bit
  increment; the event inputs from the banks are registered before any logic. The hardware
  drain finds its completion by counting the commands ahead of it (the engine completes in issue
  order), never by matching a tag. Synthesis figures: ``make synth-units
  SYNTH_UNITS=regs`` (``synthesis.rst``).

Completion order
  The drain command's completion is found as follows: when the engine takes it, the number of
  commands taken earlier and not yet completed is stored; each completion counts it down; the
  completion that finds it at zero is the drain command's. This relies on the engine's rule that
  commands complete in the order taken (maintenance document), and an assertion checks that a
  completion never arrives with nothing outstanding.

Core-domain interface
---------------------

``csr_o`` (``axl_csr_t``) carries the register values: ``hash_mask``, ``part_ways``,
``spm_ways`` (the split in effect, see "Scratchpad drain"), ``spm_base`` (low bits zero),
``pf_enable``, ``scrub_enable``, ``scrub_interval``, ``port_weight``, ``pf_part_enable``,
``pf_max_depth``, ``pf_budget``, ``pf_streams``, ``pf_mshr_reserve``, ``wb_qos``, ``wb_prot``.
``mnt_cmd_valid_o``/``mnt_cmd_ready_i``/``mnt_cmd_o`` follow the valid/ready rule; ``mnt_cmd_o``
is built at the ``GO`` write (``line_lo``/``line_hi`` from ``MNT_ADDR*``, ``bank``/``set``/``way``
from ``MNT_SETWAY``, ``part`` from ``MNT_PART``, ``way_mask`` from ``MNT_WAYS``) or at the
``SPM_WAYS`` write of a drain, and held until taken. ``mnt_done_i`` pulses once per completed
command, in issue order, with ``mnt_status_i`` valid in that cycle. The engine keeps
``mnt_busy_i`` high from the cycle after it takes a command until the cycle of the last
``mnt_done_i`` pulse; the register block covers the cycle of the hand-over itself.
``err_valid_i[k]`` is a one-cycle strobe per record. ``inj_o`` goes to every bank;
``inj_done_i[k]`` is a one-cycle strobe. ``pmu_evt_i[k]`` (``axl_pmu_evt_t``) and
``pmu_pf_issued_i`` are one-cycle strobes sampled every cycle.
