Axial-L2C test plan
===================

This plan maps the features of the specification (``architecture.rst``) to the top-level tests
that exercise them and to the cover points that show they were exercised. Expected values come
from the transaction-level reference model in ``dv/model/`` and the end-to-end scoreboard in
``dv/env/``, written from the specification's "Address map and request attributes", "Ordering
and completion" and "Error responses" sections and the AMBA AXI rules ("AMBA AXI and ACE
Protocol Specification"), never from the RTL. The scoreboard checks data and response codes,
never hit or miss. The environment and its rules are described in ``dv/README.rst``.

.. contents::
   :local:

Method
------

- One testbench top (``axl_tb_top``) is built per configuration (Gateway, Controller, smoke
  point); the test is chosen at run time with ``+test=NAME`` and the seed with ``+seed=N``. The
  lists ``dv/tests/tests_<configuration>.list`` give the runs of ``make test`` as ``name seed``.
- Every test has a cycle watchdog and prints ``TEST PASSED`` only when every submitted
  transaction completed (or, in the reset test, was dropped by a reset), the scoreboard found no
  mismatch and checked at least the test's minimum number of reads, the DRAM models found no
  protocol violation on the manager ports, and the test's own checks hold. The run script also
  fails a run on any ``%Error`` line, so every protocol-checker assertion fails the test.
- Assertions are on (``--assert``), and every run starts from random state
  (``+verilator+rand+reset+2``, random RAM content). Both resets fall before the first clock
  edge, so that every asynchronously reset flop sees a reset edge.
- X is not checked by any Verilator run: Verilator is two-state, so the RTL's and the
  checkers' ``AXL_ASSERT_KNOWN`` assertions, every ``$isunknown`` term and the scoreboard's
  unknown-byte branches never fire in ``make test``, ``make coverage``, the mutants or the
  deliberate test bugs (``dv/README.rst``, "Unknown values (X)"). X is checked only by the
  four-state gate-level reset check of the Controller netlist in Icarus (``make gatesim``,
  outside ``make test``): every flop starts at X and every control output (valids, readies,
  interrupts, PREADY) must be known after reset. X in data, from RAM contents or under traffic,
  is checked nowhere.
- Every R beat is checked and counted: a read whose beat count on the bus is not ARLEN+1, a
  check that examined fewer beats than came, or a difference at the end of the run between the
  R handshakes counted on each port and the beats the scoreboard examined (plus those dropped
  by a reset) fails the test, and a run whose ports carried R beats but which checked the data
  of none fails too (``dv/README.rst``, "Scoreboard rules").
- CI (``.ci/run``) runs ``make lint``, ``test``, ``elab``, ``coverage``, ``formal``,
  ``mutants`` and ``test-bugs`` side by side as the steps of one ``make ci`` under one job
  server (``coverage`` after ``test``) and prints each step's output, time, CPU seconds and load
  averages as it ends, then a table of every step and the total ("CI time" below). The test
  builds carry coverage, so ``make coverage`` reruns nothing after ``make test`` (its step is
  the merge and report); the mutant and test-bug copies build without coverage, at ``-O0``,
  rows side by side, each row running only its named test after one shared baseline, and every
  Verilator build compiles through ``ccache`` (installed by ``.ci/run``), so that the unchanged
  C++ of a copy is not compiled again. Every Verilator build concatenates its small files into
  ``VL_OUTPUT_GROUPS`` compiles (its large files stay compiles of their own) and compiles them
  in a sub-make that shares the jobs of ``make -j`` with every other build and run; each build
  prints its time.
- Random tests draw every port's addresses from one shared pool: a few hot set indices with 1.5
  times as many lines as the cache has ways over all banks (evictions, dirty victims, refetches)
  and cold lines over twice the capacity (capacity misses).

Features, tests and cover points
--------------------------------

Cover points named ``sb.*`` are counters of the scoreboard printed at the end of every run and
required by the test where stated; ``cov.*`` are the covergroups of the port agents
(``axl_axi_cov``: ``cg_addr``, ``cg_resp``, ``cg_wbeat``); ``ev.*`` are the covergroups of the
passive cache-event monitor bound to every bank (``axl_bank_cov_mon`` on the bank's observation
points: ``cg_hit``, ``cg_miss``, ``cg_evict``, ``cg_replay``, ``cg_fill``, ``cg_feature``),
whose event counts every run also prints as ``CACHE EVENTS`` lines. Covergroups are read from
the coverage data file when the build has ``--coverage-user``; none of them is a check.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Feature (specification section)
     - Tests
     - Cover points and checks
   * - Read and write of cacheable memory, miss then hit, all ports (Address map)
     - smoke, random, backpressure
     - every read byte against the model; ``sb.n_reads_checked`` at least the test's minimum
   * - Full-line write allocates without refill; write without write-allocate goes around the
       cache (Address map, ``AWCACHE[3]``)
     - smoke, random, races
     - data read back after each; ``alloc_pct`` knob of the generator (85% allocate)
   * - INCR and WRAP bursts, narrow and unaligned beats, multi-line bursts, partial strobes
       (AMBA address structure)
     - random, backpressure
     - ``cov.cg_addr`` (burst, length, size, unaligned), ``cov.cg_wbeat`` (empty, single, partial,
       full strobes)
   * - Dirty eviction and write-back (Eviction and write-back buffer)
     - smoke, random (final pool read-back), races
     - smoke: the DRAM model holds the written bytes after 2 x NumWays + 2 conflicting reads;
       random: read-back of every pool line at the end
   * - Ordering and completion across ports (Ordering and completion)
     - random, backpressure, reset
     - ``sb.n_reads_overlap`` > 0 required in random and backpressure; ``sb.n_bytes_ambiguous``
       and ``sb.n_reads_deferred`` printed
   * - Same-ID order of responses, R burst matching its AR (Ordering and completion)
     - every test
     - protocol checkers (in-order responses per ID, RLAST on the last beat); scoreboard: each R
       burst has ARLEN+1 beats and the data of its AR's address
   * - Responses reorder across IDs; up to 32 reads and 16 writes per port; 6-bit IDs
     - random, backpressure, random_cfg, perf_hit_bw, perf_miss_bw
     - ``cov.cg_addr`` outstanding-depth and ID bins; random: every port must reach 32 reads
       and 16 writes accepted with RREADY and BREADY low (a check)
   * - Bank hash, partition masks, port weights, AxQOS programmed at random (registers
       document; architecture, "Bank hash")
     - random_cfg
     - every register read back; data against the model under the programmed hash
   * - WLAST that disagrees with AWLEN (a requester's protocol error): flagged by the protocol
       checker; the front end counts beats from AWLEN
     - wlast
     - each port's checker counts every announced mismatch; the data as AWLEN gives it
   * - Backpressure on every channel of every port and of the DRAM models
     - backpressure
     - driver valid delays, RREADY/BREADY probabilities; DRAM ready probabilities, response gaps,
       latency 4 to 120, reordering and R interleaving
   * - Reset under traffic (Clocks and resets), each clock domain alone (registers document,
       "Resets")
     - reset
     - three resets of both domains with transactions in flight, then the APB domain alone
       (no port transaction dropped, ``PORT_WEIGHT`` kept) and the core domain alone (its
       register file back at reset values) (``sb.n_resets`` = 5, dropped transactions > 0);
       model reloaded from DRAM; at least TXNS/4 reads checked after the last reset
   * - Random initial state comes up empty
     - rand_init
     - reads of twice the capacity (at most 8192 lines) return the initial memory; no DRAM write
       while only reads were issued
   * - Refill answered SLVERR or DECERR (Error responses)
     - errors
     - same response on every beat of the error line, OKAY and correct data on the others, again
       on a repeated read; ``sb.n_resp_err_reads`` >= 16 per port
   * - Illegal bursts: FIXED, reserved type, WRAP length, WRAP alignment, AxSIZE wider than the
       port, 4 KiB crossing (Error responses)
     - errors
     - SLVERR on every R beat or once on B, write data dropped (bytes read back unchanged);
       ``sb.n_resp_err_writes`` >= 7 per port
   * - Scratchpad window at its reset place with no scratchpad way: DECERR (Address map)
     - errors
     - DECERR on reads and writes of the window, state unchanged
   * - Read-hit latency (Hit-latency budget)
     - perf_hit_latency
     - PERF line ``hit_latency``, target <= 9 cycles (Gateway)
   * - Hit bandwidth (Throughput arguments)
     - perf_hit_bw
     - PERF line ``hit_bw``, target >= 3.4 beats per cycle (Gateway)
   * - Miss bandwidth with a 100-cycle memory (Throughput arguments)
     - perf_miss_bw
     - PERF line ``miss_bw``, target >= 0.9 beats per cycle per manager port (the smallest port)
   * - Steady-state miss bandwidth with a 100-cycle memory (Throughput arguments): ``CTRL`` = 0
       and one read of each bank (the reset sweep over); then every port offers a whole-line
       read (hint "none") of a line never read before, uniform over 4 GiB, in every cycle while
       it has fewer than 32 reads in flight, IDs 0 to 63 in turn; DRAM models at a fixed 100
       cycles, in order, no backpressure; RREADY and BREADY high
     - perf_miss_bw_steady
     - PERF line ``miss_bw_steady``, target >= 0.9 beats per cycle per manager port (the smallest
       port) over the 2,500 cycles from 400 cycles after the stream's first AR handshake; the
       test checks a mean of at least 30 of 32 reads in flight per port over the window,
       distinct lines and ``CTRL`` read back as 0
   * - Atomics: AtomicStore and AtomicLoad with the eight operations at 1, 2, 4 and 8 bytes,
       big-endian CLR, EOR and SET, AtomicSwap, AtomicCompare (equal and unequal, start and
       midpoint of the outbound window), concurrent atomics from every port to one location,
       refused atomics (Atomic unit; Error responses)
     - atomics
     - scoreboard: response of B and every R beat, the returned old value of every atomic by the
       byte rule of reads, the value it leaves; ``sb.n_atomics_checked``; the test: serial order
       of its concurrent atomics, SLVERR and unchanged memory for refused ones
   * - Atomics and exclusive accesses in random traffic: every accepted atomic kind and
       exclusive sequences (exclusive read, then its exclusive write once the read completed;
       exclusive writes without a reservation) mixed with the random test's traffic on every
       port over the shared pool (Atomic unit; Port front end, exclusive monitor)
     - random_amo
     - scoreboard: every returned old value, every value left, every exclusive outcome;
       ``sb.n_atomics_checked``, ``sb.n_excl_reads``, ``sb.n_excl_pass`` and
       ``sb.n_excl_fail`` > 0 required
   * - Exclusive accesses: pass, fail after an intervening write from any port, other address or
       size, no reservation, second use, eight reservations per port, illegal exclusives (Port
       front end, exclusive monitor)
     - exclusives
     - scoreboard: EXOKAY on legal exclusive reads, every exclusive write's outcome against
       ``axl_ref_excl`` (must fail, may pass, must pass), no data from a failed one;
       ``sb.n_excl_pass``, ``sb.n_excl_fail``
   * - Scratchpad split with drain, scratchpad reads and writes, DECERR beyond the scratchpad
       ways, return of the ways (Address map, scratchpad window)
     - spm
     - every scratchpad and dirtied cacheable line read back; register error responses
   * - Maintenance by range, set and way, partition and whole cache; command queue; completion
       status (Maintenance engine)
     - maint
     - DRAM holds the model's lines after a clean; invalidated lines reload from DRAM
   * - Atomic throughput (Throughput arguments)
     - perf_atomic
     - PERF line ``atomic_rate``, target <= 4 cycles per atomic (Gateway)
   * - Prefetch (Throughput arguments)
     - perf_prefetch
     - PERF line ``prefetch_hit``, target >= 90% (Gateway): resident share of the demand reads
       after each stream's first four lines, by the banks' S3 state (below)
   * - Prefetch with streams that cross a 4 KiB page (Throughput arguments): eight ascending
       streams of 64 lines, each starting at a random line of its page other than the first
     - perf_prefetch_cross
     - PERF line ``prefetch_hit_cross``, target >= 90% (Gateway): share of the demand reads
       after each stream's first four lines whose line was resident at the read's AR handshake
       (the line's refill had ended at the DRAM model before it; below)
   * - Prefetch over stream count, rate, length, placement, direction and stride
     - pf_table
     - printed table ``PFTABLE``, no target; fails only when a row cannot be measured
   * - Wait table: requests parked and replayed, parks behind a parked request of the line,
       the table full (the window held), parked writes acknowledged with the bytes they carried
       (bank document, "Wait table")
     - wr_park
     - scoreboard: every read, atomic return and exclusive outcome; the test fails unless the
       stressed bank's ``obs_park``, ``obs_park_behind`` and ``obs_hold`` (table full) each
       fired at least once (counted by ``axl_bank_race_mon`` into ``axl_bank_evt_log``)
   * - The testbench itself: reference-model arithmetic, every scoreboard rule (plain, atomic and
       exclusive records made up to pass and to fail), the storage error injector
     - selftest
     - hand-worked values; each made-up mismatch flagged and each legal record accepted; a
       double-bit error injected under a written line answered SLVERR

Races of the specification
--------------------------

A race is "covered" only when a cover point shows that the racing condition occurred inside the
cache; the stimulus alone does not count. Each race has a directed test that makes it happen by
construction and one bin of ``cg_race`` in the race monitor bound to every bank
(``dv/checkers/axl_bank_race_mon.sv``), which follows the bank's ports and the ports of its MSHR
file and counts the exact event; every run prints the counts as ``RACE EVENTS`` lines, and
``make coverage`` lists each bin with its count and fails when a race has fewer than 100 hits
in a shipped configuration (Gateway, Controller; race 1 counts ``victim_remiss`` and
``victim_remiss_wb`` together) unless ``known_issues.rst`` lists that race and configuration in
its section "Races below target" (``dv/scripts/coverage.sh``, ``coverage.rst``).
The count of 100 is the project's target: the specification asks the environment to exercise
the races and names no count; 100 hits over a configuration's runs make a race part of the
regular stimulus rather than a corner that one seed reaches.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Race
     - Directed stimulus (test)
     - Cover point (``cg_race``)
   * - 1. A dirty victim still in the write-back buffer while a new miss to the same line issues
     - ``races``, victim re-miss: the DRAM models stop taking AW and W; every way of one set is
       written (dirty); reads of new lines of the set evict ``min(ways, 2 + NumWb)`` dirty
       lines (the memory side takes two, the rest stay in the bank's buffer); another port
       re-reads every dirtied line; the DRAM channels reopen. 80 iterations per run. Then
       20 iterations with write acknowledgements 200 cycles late: every way of a set written,
       as many reads of new lines of the set, every target re-read from another port.
     - ``victim_remiss``: an MSHR allocation that waits for the write-back of its own line
       (the bank's ``obs_wb_wait``: the victim not yet handed to the memory side);
       ``victim_remiss_wb``: a demand request for line L accepted while a whole-line
       write-back of L that is not a clean's has been handed over and not yet acknowledged
       (its entry still in the buffer). On Controller the memory side tracks as many
       write-backs as the bank has entries (two), so a victim is nearly always handed over at
       once and ``races`` reaches only ``victim_remiss_wb`` there
   * - 2. A write merging into an MSHR whose fill is arriving
     - ``races``, fill merge: a partial write-allocate miss (MSHR without read target), then
       every port writes other bytes of the line back to back from before the refill can
       return (fixed DRAM latency 40) until after its install. 120 iterations per run.
     - ``merge_fill``: a write merged into MSHR ``e`` (``u_mshr.mrg_wr_i``, ``mrg_idx_i``)
       between the presentation of ``e``'s fill at the bank (``fill_valid_i``,
       ``fill_i.mshr``) and its install (``u_mshr.inst_release_i``, ``inst_idx_i``)
   * - 3. A range clean overlapping live writes
     - ``races``, clean against writes: 64 dirty lines, a range clean of them, every port
       writing the same lines while the clean walks; write-backs answered after 150 cycles.
       11 cleans per run.
     - ``clean_wr_hit``: a write to line L accepted by the bank while the write-back that a
       clean of L handed over (the first write-back of L within 2,048 cycles of the clean's
       acceptance: on Controller a clean waits for one of the two write-back entries) is
       unacknowledged
   * - 4. Ways moved to scratchpad while they hold dirty lines
     - ``race_spm``: the upper half of the ways filled with dirty lines in at least eight sets
       of every bank, more where fewer would leave under 128 dirty lines in the moving ways (all
       64 sets on Controller, 16 on the smoke point), taken out of the partitions, then ``SPM_WAYS`` written with no software clean
       (the drain of the architecture's "Maintenance barrier and way-mask commands") while
       every port reads and writes the same sets; every dirtied line read back and compared
       in the DRAM
     - ``spm_drain_dirty``: a set/way clean-and-invalidate of way w that pushed a dirty line,
       where w then enters ``spm_ways`` within 4,096 cycles of the bank's last SYNC (the drain
       ends with one SYNC per bank, and a way enters the split in effect only when the drain
       has completed: registers document, "Scratchpad drain (hardware)")
   * - 5. An uncorrectable error found on a dirty victim during eviction
     - ``race_uncorr``: a dirty line alone in its set, two bits of word 0 flipped by the
       storage error injector, the set filled (batches of ``NumWays + 1`` reads) until the
       line's ``AXL_ERR_WB_UNCORR`` record is read from the error queue (the test fails
       without it), the line read back (SLVERR on the beats of word 0, OKAY and data
       elsewhere: "Poison and error containment"). 100 lines per run, four at a time, each in
       its own set (four is the error record queue's depth, so no record is lost); on the
       64-set configurations lines 64 to 99 are a second pass after a whole-cache
       clean-and-invalidate.
     - ``wb_uncorr``: an error record of kind ``AXL_ERR_WB_UNCORR``

The same monitor counts ``mshr_full`` (a request offered while no MSHR is free). Write-back
buffer full and target list full have no observation point on the bank's ports and are not
counted by the monitor; ``pmu_events`` makes parked requests happen by construction and counts
them exactly through the performance counters. The monitor also passes the bank's wait-table
observation points (``obs_park``, ``obs_park_behind``, ``obs_park_again``, ``obs_hold``) to
``axl_bank_evt_log``, where ``wr_park`` reads them (below), and prints their totals at the end
of every run as ``WAIT EVENTS`` lines; they are counts, not bins of ``cg_race``.
``race_spm`` and ``race_uncorr`` are written from the architecture (hardware drain, per-word
poison, poison in the DRAM model and the scoreboard); ``race_uncorr`` uses the testbench's
storage injector, not the register-based error injection (``axl_inj_t``).

Counts of the race tests alone (``races``, ``race_spm``, ``race_uncorr``), seed 1, on the
RTL of commit ``fb0e79e`` with the tests as now (``make BUILD=<dir>
<dir>/test/<cfg>/<test>.1.res``, the ``RACE EVENTS`` lines of the logs and the runs' coverage
data, not a full ``make coverage``): ``wb_uncorr`` 100 on each configuration;
``spm_drain_dirty`` Gateway 256, Controller 128, smoke point 128; race 1 (``victim_remiss`` plus
``victim_remiss_wb``) Gateway 456 + 274, Controller 42 + 78.

Performance tests
-----------------

Each prints one line
``PERF name=<name> value=<v> unit=<u> target=<op><t> cfg=<configuration> status=<MET|MISSED>``.
The specification states its targets on Gateway; on the other configurations the figure is
printed with ``target=none status=INFO``. On Gateway a missed target fails the test unless
``known_issues.rst`` lists it in its section "Performance targets missed" (``<cfg>/<name>`` in
the first column); a figure that met its target in the last release
(``dv/tests/perf_release.tsv``) fails outright when it misses now, listed or not; a listed miss
that is met fails (``axl_test_base::perf_verdict``, ``dv/README.rst``). On Controller and the
smoke point no figure is checked (the specification gives none), so a slower design passes
there. A data mismatch fails the test as always.

- ``perf_hit_latency``: one port, unloaded; each of 32 lines is read once, then read again alone
  with RREADY high; the figure is the largest count, over the second reads, of cycles from the
  AR handshake (edge 0) to the edge at which the first R beat becomes valid, as the
  specification's hit-latency budget counts (with RREADY high that beat is taken one edge
  later, so the figure is the R handshake edge minus the AR handshake edge minus one).
- ``perf_hit_bw``: a working set of consecutive lines (a quarter of the capacity, at most 1024
  lines) is read once; then every port issues 400 random whole-line reads of it (up to 32
  outstanding, RREADY high); the figure is R beats of all ports per cycle between the first and
  the last R beat of the measured reads.
- ``perf_miss_bw``: DRAM models with a fixed 100-cycle latency, in order, no backpressure; every
  port issues 300 whole-line reads of distinct untouched lines; the figure is the smallest, over
  the manager ports, of R beats per cycle between that port's first and last R beat.
- ``perf_hit_latency`` also prints the count from the AR handshake to the first R handshake.
- ``perf_miss_bw_dirty``: ``perf_miss_bw`` after every line of the capacity has been written, so
  that every victim is dirty and write-backs share the manager ports; target >= 0.9 beats per
  cycle per manager port (Gateway).
- ``perf_miss_latency``: an unloaded read miss, 100-cycle DRAM, 32 samples one at a time; the
  figure is the largest count from the AR handshake to the first R handshake; target at most
  the memory model's latency plus 16 cycles (116).
- ``perf_hit_under_miss``: ports 1 to N-1 read a resident working set at random (300 reads each)
  once with port 0 idle and once while port 0 issues, to lines of bank 0 that are not
  resident, atomic misses, stores to lines whose read miss is in flight and more misses than
  bank 0 has MSHRs; the figure is the ratio of the two hit bandwidths; target >= 0.95.

Targets. The specification's Gateway targets: read-hit latency at most 9 cycles
(``perf_hit_latency``), hit bandwidth at least 3.4 of 4 beats per cycle (``perf_hit_bw``), miss
bandwidth at least 0.9 beats per cycle per manager port with a 100-cycle memory
(``perf_miss_bw``), prefetch at least 90% of demand reads hitting after each stream's first four
lines with eight ascending streams (``perf_prefetch``, and ``perf_prefetch_cross`` on streams
that start anywhere in a page), atomics one per four cycles after the first
(``perf_atomic``). The project adds the targets below, which the specification does not state;
a target is not changed after a result.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Test
     - Target
     - Reason
   * - ``perf_hit_under_miss``
     - at least 0.95
     - The specification's cache is non-blocking: misses, atomic misses, stores behind misses
       and more misses than MSHRs on one port must not stall the other ports' hits; 0.95 of
       their bandwidth with that port idle leaves room for the bank cycles the misses' refills
       and installs take.
   * - ``perf_miss_latency``
     - at most the memory latency + 16 cycles (116)
     - Bounds the cache's own cycles on a miss: the miss-bandwidth argument
       (``architecture.rst``, "Throughput arguments") counts about 20 cycles of cache and
       manager latency per refill beside the memory's 100, and 16 keeps the read path inside
       that.
   * - ``perf_miss_bw_dirty``
     - at least 0.9 beats per cycle per manager port
     - The specification's miss bandwidth with every victim dirty, so that the write-backs share
       the manager ports with the refills: a miss stream that evicts dirty lines must not lose
       the read bandwidth.

Stimulus of the random tests
----------------------------

``random`` (and ``backpressure``, ``random_amo``, ``random_cfg``, which build on it) also drives:
RREADY and BREADY random per port (60 to 100% and 50 to 100% of cycles; lower in
``backpressure``); W data ahead of its AW on a quarter of the writes (AWVALID held back for 1
to 6 cycles after the write's W data reaches the head of the W channel; driver knob
``w_lead_pct``); IDs over the whole 6-bit range (``random_amo`` keeps 0 to 15 beside its
exclusive and atomic IDs); bursts of 256 beats on every port (full width over a whole 4 KiB
page, and byte size); and the port limits, checked: RREADY and BREADY held low until every
port has 32 reads and 16 writes accepted (the test fails when a port does not get there).
``random_cfg`` programs random ``HASH_MASK0/1`` (after reset, while the cache is empty),
``PORT_WEIGHT`` and non-empty ``PART_WAYSn``, checks each read-back, and sends AxUSER partition
IDs on half of its transactions; AxQOS is random on every random transaction. ``reset`` also
resets each clock domain alone with port traffic in flight (APB alone: nothing dropped, a
written register kept; core alone: the register file back at its reset values).
``wlast_chk`` drives WLAST mismatches on purpose, tells the protocol checkers
(``chk_wlast_mismatch_ok``) and checks that each port's checker counted every one; that switch
is the only assertion control of the test (no ``$assertoff``: every other assertion of the
design and the checkers stays on); elsewhere a WLAST that disagrees with AWLEN is an error of
the checker.

Mutants
-------

``make mutants`` runs the table ``dv/mutants/mutants.tsv`` with ``dv/scripts/mutants.sh``: 30
one-line faults of the RTL, half in control logic. Columns: id, file, line, class (control or
data), configuration, old text (exactly once on that line), new text, test, seed, checker that
must report the fault, waiver reason (empty, at most two rows), note.

- Each row is applied to a copy of ``rtl/`` under ``$(BUILD)/mutants/<id>/`` (the rest of the
  repository linked, never changed); the copy's testbench of the row's configuration is built
  with the Makefile's own rule (no coverage, C++ at ``-O0``, every build through one compiler
  cache, ``ccache``) and the row's test runs once with its seed. The same test first runs on the
  unmodified baseline copy that the test-bug table shares (``dv/scripts/row_base.sh``,
  ``$(BUILD)/row_base/``: each configuration built once and each configuration, test and seed
  run once for both tables), which must pass, or the row is not run; its build fills the
  compiler cache for the rows' unchanged C++. Rows run side by side (``MUTANT_JOBS``, half of
  the Makefile's ``JOBS``; each build takes its compile jobs from the make job server it runs
  under, two without one).
- A kill counts only when the named checker reports the fault in the log: ``scoreboard``
  (``SCOREBOARD MISMATCH``), ``assertion`` (an ``%Error`` of a file under ``rtl/``),
  ``protocol`` (an ``%Error`` of ``dv/checkers/``), ``watchdog`` (the test's cycle watchdog),
  ``test`` (the test's own ``CHECK FAILED``). A build error, a wall-clock time-out, a crash or
  a report by another checker is no kill. A survivor gets a new test, or is shown equivalent
  (``eqy`` or ``mcy``), or is waived with its reason in its row's waiver field; more than two
  waivers fail the target, and any other survivor fails it too (no mention elsewhere, in
  ``known_issues.rst`` or a note, lets a survivor pass).
- A row whose waiver field reads ``eqy:<template> <reason>`` names an equivalence proof: when the
  mutant survives its test, ``dv/scripts/mutant_eqy.sh`` checks that the copy differs from ``rtl/``
  in the mutated file only, fills the template (``dv/formal/mutant_<id>.eqy``) with flat file lists
  of both trees and the row's configuration parameters from ``cfg.mk``, and runs ``eqy``
  (``EQY_JOBS``, default 2; ``EQY_TIMEOUT``, default 3600 s). The row is ``PROVED EQUIVALENT`` only
  when eqy reports the designs equivalent and every partition that it listed has its own proof line;
  a failed or unknown partition, an error or a time-out fails the target. Such a row is not a
  waiver. ``m26`` (ARCACHE into the read request) is such a row: ``dv/formal/mutant_m26.eqy`` proves
  the Controller top with the mutant equivalent to the design (the request path through the port
  front ends and their read split flattened and mapped to single-bit cells, every other unit a black
  box whose inputs are proved equal; Yosys asserts first that no output port and no black box is in
  the fan-out of ARCACHE). Its ``[collect]`` rule joins the bits of each matched net into one
  partition: 540 partitions on Controller on this RTL (394 on the RTL of the times below), each
  proved by SAT-based temporal induction at depth 2,
  instead of 16,138 single-bit ones. With ``EQY_JOBS=2`` the row took 186 s in
  ``dv/scripts/mutants.sh dv/mutants/mutants.tsv OUT m26`` (two testbench builds through a warm
  compiler cache, the two ``pmu`` runs and the proof; the proof alone 70 s), against 1,125 s for the
  row with single-bit partitions, whose proof alone took 1,079 s on the same machine
  (``dv/scripts/mutant_eqy.sh``, ``EQY_JOBS=2``). A control, the same template on a copy with ARQOS
  instead of ARCACHE zeroed (a field that reaches the crossbar and the refill), fails (results in
  ``known_issues.rst``, "Mutation sign-off").
- The configuration is the smallest that holds the line (Controller, then the smoke point,
  then Gateway), from the coverage data of ``make coverage``: the smallest configuration whose
  runs reached a coverage point on the line. A configuration ``unit:<unit>/<tb>`` names a unit
  test of ``dv/unit/unit_tests.list`` instead (its test column is the same ``<unit>/<tb>``):
  the copy's unit test is built (C++ at ``-O0``) and run with the row's seed, and an ``%Error``
  of a file under ``dv/unit/`` (the unit test's own check) counts as ``test``. It serves a line
  of a cell that no configuration instantiates, and a line that a unit test exercises in the
  Controller parameters of its unit more directly than a top-level test does.

The draw happens once, on the integrated design:
``make mutants-draw`` (``dv/scripts/mutants_draw.sh``, optional arguments seed and coverage
folder) lists the eligible lines of every ``rtl/<unit>/*.sv`` (statements that assign, select
or branch; not comments, declarations, port lists, instances, loop headers, enum literals,
constant tables, the functions that the coverage exclusions name as evaluated at elaboration,
or the ``ifndef SYNTHESIS``, ``ifndef AXL_ASSERT_OFF`` and ``ifdef AXL_ASAP7`` blocks), classes
each line control (a condition, or an assignment to a valid, ready, state, counter, pointer,
select, enable, grant, full or empty signal and the like) or data (everything else), and draws
15 of each class with ``shuf``, seeded from the commit hash of the merged tree (so that the
draw can be repeated and checked), one line per unit in turn over a shuffled unit order. It
writes the table skeleton and refuses to overwrite a table; the new text, the test, the seed
and the checker of each row are then written by hand from the specification, and the table is
committed with its generator's seed in its header.

Row ``m16`` was first drawn on ``axl_wrr_arb``, a cell that no configuration instantiated
(its row ran against the cell's own unit test). The cell was removed with its unit test and
proofs, and the row redrawn by the draw's own rule: ``dv/scripts/mutants_draw.sh`` with the
table's seed on the RTL without the cell, into a scratch table, gives for the same slot (unit
``common``, class data) ``rtl/common/axl_qos_wrr_arb.sv`` line 72, the highest-QoS set of the
crossbar's arbiter; the configuration is Controller (the smallest that has a point in the
file), the fault drops the eligibility term, the test is ``smoke``. On the integrated RTL of
release 1.0, ``dv/scripts/mutants.sh dv/mutants/mutants.tsv OUT m16 m06 m20 m18`` (the redrawn
row and the rows of the MSHR and write-back buffer, whose lines moved with their RAM storage)
killed all four: ``m16`` by the arbiter's assertion ``a_gnt_not_eligible`` in ``smoke``,
``m06`` and ``m18`` by design assertions, ``m20`` by the test's DRAM check (737 s, four jobs).
The other rows were not run on this RTL outside ``make mutants``.

The table was drawn once with ``make mutants-draw``, seed
``143ef777d7e8fc1df713c348ce6c2be6a3ea2a4f``, without coverage data (``make coverage`` had not
been run on that tree): every row got Controller and a note,
which holds, since Controller instantiates every unit. Rows were then moved where the note
says: to a unit test whose Controller-parameter testbench checks the line's function directly
(prefetcher, scrubber ageing, FIFO), and one row (``axl_mem_wb``'s same-line check) to the smoke point, whose ``races`` run makes
victim re-misses (Controller's, with two write-back entries, makes none). The register block's
unit test fails unmodified (``dv/tests/known_failures.list``), so its two rows use top-level
tests. Where the first run showed the fault reported by another checker than the one named
(an assertion of the RTL stopping the run before the test's own check or the scoreboard), the
checker column names the one that reported it. The replacement-order faults (``axl_repl``)
survived every existing test, since no test checked the replacement order: the test ``repl``
was written for them. Results, run time and the rows not yet closed: ``known_issues.rst``,
"Sign-off checks of a release".

The machinery was tried before the draw on a scratch table of five rows outside the repository
(Controller, seed 1; about ten minutes with two mutants at a time on a loaded 8-core machine,
about two minutes per mutant build at ``-O0`` with the shared compiler cache): a flipped bit of
the bank's read-hit data with ``smoke`` was killed by the scoreboard, the reorder buffer's
per-ID order ignored with ``random`` by the front end's assertion, a dropped dirty-victim push
with ``smoke`` by the scoreboard and the test's own DRAM check; a disabled scrub step with
``smoke`` survived (``smoke`` does not scrub), and the dropped push again, with ``watchdog``
named as its checker, was reported as no kill (reported by the scoreboard, not the watchdog).
``mutants_draw.sh`` was run on the current tree into a scratch file (30 rows, 15 of each
class, every unit but ``include`` drawn).

- ``perf_prefetch``: DRAM models with a fixed 100-cycle latency; ``min(8, NumStreams)``
  ascending streams of 64 whole-line reads, one stream per ID, spread over the ports, 1 MiB
  apart, each starting at a line of its 4 KiB page drawn from the seed (0 to 63, so that most
  streams run into the next page; the requirement names no start in the page), each reading
  one line per 32 cycles, hint normal, register fields at reset. Every
  demand read is classified by the cache's own state at its S3 decision (the passive monitor
  ``dv/checkers/axl_pf_class_mon.sv``, bound to every bank, reads the tag compare and the MSHR
  lookup of the read's line when the read passes S3; a squashed or parked read is classified
  when it finally passes): resident (a valid way matches), in flight on an MSHR opened by a
  prefetch, in flight on an MSHR opened by a demand access, or miss. The figure is the resident
  share of the reads after each stream's first four lines (an in-flight hit is not a hit, as
  the architecture defines the target). The test also prints the count by bus latency (first R
  beat within 18 cycles of the AR) for comparison: with several streams on one port, R-channel
  queueing delays resident hits beyond that window, so the latency count is lower than the
  banks' count. The test fails when a measured read was classified by no bank or nothing was
  measured, never on the figure. The monitor also counts decisions whose action differs from
  the state it saw (a tag hit not answered as a read hit, an MSHR hit not merged, a miss not
  allocated) and the test prints that count when it is not zero.
- ``perf_prefetch_cross``: the requirement's point with page crossings, as a reproduction:
  register fields at reset (``CTRL.PF_ENABLE`` = 1, checked), DRAM models with a fixed
  100-cycle read latency, in order; eight streams, stream ``s`` reading whole lines (INCR, hint
  normal, ID ``s``, port ``s`` mod ``NumPorts``) at lines ``B_s + i``, ``i`` = 0 to 63, one every
  32 cycles (read ``i`` submitted at cycle ``32 i + 4 s``); ``B_s`` a line of its own 4 KiB page
  other than the first, drawn from the seed, the pages 1 MiB apart, so every stream crosses one
  page boundary. A read counts as a hit when its line was resident at its AR handshake: the
  last R beat of a manager-port read of the line had come at a DRAM model (the models' refill
  record, ``rd_end``) before the read's AR handshake at the port, both on the count of
  ``ctrl.cycle``. A read of a resident line is a hit however long it waits behind other traffic
  (the requirement's measure); the classification is independent of the cache's state.
  Figure: hits among the 480 reads after each stream's first four lines; the test fails below
  90% on Gateway (the performance-target rule of ``axl_test_base``), when the count of measured
  reads is not 480, or when a read was classified by no bank. Printed for information: the
  banks' S3 classes and each read on which they and the refill record disagree, and the share
  of reads whose first R beat came within 12 cycles of the AR (the specification's 9-cycle hit
  latency plus 3), which bank contention pushes below the resident share. Seeds 1 to 3 in the
  Gateway list; not listed for Controller and the smoke point, whose MSHR-bound rate is below
  the test's rate (below).
- ``pf_table``: the measurement of ``perf_prefetch``, one row per case, in one run per configuration
  (rows in fresh address regions, the cache drained between rows). Rows: 1, 4, 8 and 16 ascending
  streams at one line per 32 cycles; periods 16 and 64 with 8 and 16 streams; lengths 32 and 128
  lines with 8 streams; 4 and 8 streams placed so that their lines of one index share a bank; 1 and
  8 descending streams; strides 2, 4, 8 (``pf.rst``'s largest stride) and 9 (beyond it); these
  rows start every stream at the first line of a 4 KiB page (placement ``page``). Then streams at
  a line of their page drawn from the seed (placement ``line``): 8 streams of 64 lines, 1 and 8
  streams of 256 lines (four pages, several crossings each) and 8 descending streams of 64
  lines; 8 page-aligned streams of 256 lines (three crossings each); and last the
  configuration's MSHR-bound rate and half of it. Not the full cross product of streams, periods and
  lengths (about twice the rows and run time). The same rows run on every configuration. Columns:
  reads measured, resident, in flight on a prefetch MSHR, in flight on a demand MSHR, miss, the
  latency count, and the row's cycles.
- MSHR-bound rate (``pf_table``'s last two rows: at the bound and at half of it): a prefetched line
  holds an MSHR from allocation to install, at least the model's 100 cycles plus the refill request
  and install, about 120 cycles, and prefetches may hold ``NumMshr - NumMshr / 4`` MSHRs per bank at
  the reset ``pf_mshr_reserve``. ``n`` streams of one line per ``T`` cycles hold about ``120 n / T``
  MSHRs, so ``T >= 120 n / (NumBanks (NumMshr - NumMshr / 4))``: Controller (one bank of 4 MSHRs, 3
  for prefetches, two streams) one line per 80 cycles per stream; the smoke point (two banks of 8, 6
  each, four streams) one line per 40 cycles; Gateway (four banks of 16, 12 each, eight streams) one
  line per 20 cycles. Faster streams than that bound cannot all be prefetched on that configuration,
  whatever the prefetcher does (``perf_prefetch``'s rate of one line per 32 cycles is beyond it on
  Controller and the smoke point).
- Measured with the tests above (Verilator 5.052, seed 1; resident share of the reads after each
  stream's first four lines):

  - ``controller/perf_prefetch.1``: 0 of 120 resident (120 misses), 0 by latency.
    ``controller/pf_table.1`` (36 s wall time, run before the half-rate row was added): 0% to
    1.7% on every row at periods 16 to 64 (one bank of four MSHRs serves about one line per 30
    cycles in all: the 8-stream rows took about 15,700 cycles for 512 lines); 8.3% resident and
    57.5% in flight on a prefetch MSHR at the MSHR-bound rate (two streams, one line per 80
    cycles).
  - ``smoke/perf_prefetch.1``: 2 of 240 resident (4 in flight on a prefetch MSHR, 234 misses),
    0 by latency. ``smoke/pf_table.1`` (33 s wall time): one stream ascending or descending
    96.7% (latency count 90.0%); four streams at period 32 0.8%, placed on one bank 2.1%;
    8 and 16 streams 0% to 0.2% (more streams than the smoke point's four entries); strides
    2 to 9 with 8 streams 0%; at the MSHR-bound rate (four streams, one line per 40 cycles)
    13.3% resident and 41.2% in flight, at half of it (80 cycles) 99.6%.
  - Gateway: the figures of ``gateway/perf_prefetch.1`` and ``gateway/pf_table.1`` are in
    ``doc/known_issues.rst`` ("Performance targets" and "Weaknesses").

Ordering, exclusives, atomics, acceptance and error containment
----------------------------------------------------------------

Directed and random tests of the revision that places the exclusive decision at the bank's
ordering point, keeps poison per 64-bit word, accepts big-endian arithmetic atomics and the
16-byte AtomicCompare, checks WLAST and takes the specified outstanding transactions
(``architecture.rst``: "Exclusive accesses", "Poison and error containment", "Performance
events and error injection"; ``fe.rst``; the registers document's "Error injection" and error
record queue). Every one of them also runs under the scoreboard's rules (``dv/README.rst``),
which decide exclusives strictly and check coherence order and atomic serialization. Lists:
smoke, Controller and Gateway, except ``spm_cross`` (the test-only configuration ``spm2k``
of ``cfg.mk``) and ``qos_share`` (smoke and Gateway). The test-only configuration ``bank1m``
(one bank of 16 ways holding 1 MiB, whose replacement state is split into four arrays, the only
point that builds that branch of ``axl_repl``) runs ``smoke``, ``random``, ``repl`` and ``maint``
(``dv/tests/tests_bank1m.list``).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and check
   * - ``id_order``
     - Slow memory; per port and ID a write-allocate miss then an illegal FIXED write on the same
       ID (SLVERR possible at once), and a read miss then an illegal FIXED read: the first
       response of the ID must be the miss's OKAY (scoreboard pairs responses in address order;
       the test checks each response).
   * - ``excl_race_id``
     - Port 0, IDs 1 and 2 exclusive-read one granule, then both exclusive writes back to back:
       exactly one EXOKAY, the failed one writes nothing; a third ID on another line passes.
   * - ``excl_race_port``
     - Two ports reserve one granule and send their exclusive writes in the same cycle: exactly
       one EXOKAY.
   * - ``excl_clear``
     - Port 0 exclusive-reads; another port writes the line (plain write or AtomicStore, OKAY,
       B seen); port 0's exclusive write, 0 to 3 cycles later, must answer OKAY and write
       nothing.
   * - ``excl_random``
     - Six in ten transactions exclusive from every port on eight shared lines, with plain
       traffic and atomics; every outcome decided strictly by the scoreboard.
   * - ``outstanding``
     - With RREADY low, 32 reads of one, two and four lines each must all be accepted (AR
       handshakes); with BREADY low, 16 whole-line writes (AW and every W beat).
   * - ``amo_be``
     - Big-endian AtomicLoad and AtomicStore ADD, SMAX, SMIN, UMAX, UMIN at 1 to 8 bytes with
       sign and carry boundary operands, little-endian controls, and the 16-byte AtomicCompare
       (two beats on a 64-bit port, one on a 128-bit port; start and midpoint; equal and not):
       old value and read-back against ``axl_ref_amo``.
   * - ``wlast``
     - Whole-line writes with WLAST on no beat, the first beat or a middle beat: SLVERR, nothing
       written; the next bursts on the same and another ID answer OKAY with their data.
   * - ``spm_cross``
     - A 2 KiB write from scratchpad slot 0 into slot 1 (no scratchpad way there) answers DECERR,
       writes its slot-0 lines and none of slot 1 (per-line decode, ``fe.rst`` "Checks and
       decode"); the crossing read answers OKAY with slot 0's data and DECERR on slot 1's beats.
       Needs 2 KiB slots: run on the test-only configuration ``spm2k`` of ``cfg.mk`` (Controller
       with 8 ways; ``dv/tests/tests_spm2k.list``, built by ``make test`` only).
   * - ``qos_share``
     - Saturation of bank 0 by single-beat reads of resident lines from every port, for four
       settings of ``PORT_WEIGHT`` and AxQOS: each port's share of the AR handshakes in a window
       where every port still has reads to issue against ``credits / sum of credits`` of the
       crossbar's "QoS and bandwidth share" (5 points absolute), and each port's longest wait at
       the head of its queue (from the later of its AR and its port's previous first R beat),
       counted in first R beats of all ports (one per bank transfer), against the starvation
       bound ``2 (NumReq - 1) x 120 + NumReq``.
   * - ``poison_spm``
     - Register-armed double-bit error in word 5 of a scratchpad line, partial writes of words 2
       and 0 and of word 5, then an 8-byte write of all of word 5: SLVERR on word 5's beats only
       after each; a full-line write clears it (OKAY on every beat with the written data); an
       uncorrectable data record of the line and word in the error queue.
   * - ``poison_flip``
     - Double-bit error in word 0 of a cached line, a 4-byte write hit to it, then a single-bit
       injection into word 0 (four bit positions): still SLVERR on word 0's beats only.
   * - ``poison_evict``
     - Dirty line with an injected double-bit error in word 2, evicted unread: error record of
       kind ``AXL_ERR_WB_UNCORR`` for the line and word, ``IRQ_STATUS.ERR_UNCORR`` and
       ``irq_err_o``, the DRAM image holds word 2 poisoned and no other word; the refill answers
       SLVERR on word 2's beats. A line poisoned in the DRAM model: an 8-byte write hit of the
       word leaves it poisoned (SLVERR), its write-back leaves the DRAM image with that word
       poisoned and the refill answers SLVERR there; a full-line write hit clears it (OKAY), and
       its write-back leaves the DRAM image with the full-line write's data and no word of the
       line poisoned (refill OKAY). That last eviction sends its 2 * Ways misses one at a time,
       each installed before the next, so that the tree pseudo-LRU must replace the line; the
       other evictions send them at once.
   * - ``inj_random``
     - Random traffic with register-armed injections (one in four double-bit) in random banks,
       words and bits; every OKAY beat's data checked. SLVERR is accepted only where the
       double-bit injections explain every SLVERR answer of the run at once: each answer names
       a 64-bit word of its bytes, each word so named has its own injection, armed before the
       answers that name it, in the word's bank at the word's index (a 128-bit beat spans two
       words and may have either poisoned, so earlier ties are searched again when a new answer
       finds none free). Each double-bit injection is printed when armed and, at the end, with
       the word it explains.
   * - ``scrub``
     - Patrol scrubber: switched on at interval 1 during back-to-back atomics to set 0 (dropped
       steps); register-armed single-bit errors found by the scrubber (record kind, source
       scrub, line, word), ``ERR_CE_COUNTk`` reaching ``ERR_CE_THRESH`` (``CE_THRESH``,
       ``irq_err_o``, cleared by a write); a double-bit error found by the scrubber, SLVERR on
       its word's beats; six reporting reads into the four-entry record queue (``COUNT``,
       ``ERR_LOST``, ``OF``, ``ERR_OVF``); random traffic and single-beat hit trains from every
       port with the interval changed while scrubbing (urgent steps), data checked by the
       scoreboard.
   * - ``pmu``
     - The eight counters with every event of ``axl_pmu_evt_t`` and the port and partition
       filters over directed workloads: exact read/write hit and miss, atomic and filtered counts
       from the stimulus, the cycle count between the two ``PMU_CTRL`` writes, corrected and
       uncorrected ECC events equal to the records read, bounds for MSHR-full, park, replay,
       eviction, write-back and prefetch events; stopped counters, ``RESET``; ``PMU_OCCn`` per
       partition after misses, write misses and a partition clean and invalidate.
   * - ``pmu_events``
     - Every performance event against a count that is not the design's event output, from an
       emptied cache (every ``PMU_OCCn`` 0 after a whole-cache clean and invalidate): exact
       write misses, evictions and write-backs of one set filled past its partition's ways
       (write-backs also equal to the DRAM models' write bursts and the bank-port monitor's
       write-back handshakes), ``PMU_OCCn`` after each phase; exact parked requests (reads
       beyond the four secondary targets of one MSHR, ``wait-table entries - 1`` of them),
       read misses and hits of that line, with partition and requester filters both ways;
       MSHR-full cycles within 12 of the distance from the bank's last accepted request to its
       first fill (bank-port monitor, ``NumMshr`` misses, 600-cycle DRAM); exact prefetches
       issued (prefetch requests accepted by the banks), useful and late prefetches and read
       hits and misses (the classification monitor's resident and prefetch-MSHR classes of each
       demand read) over a slow and a fast ascending stream; partition ID 7 counted as
       partition 0 where ``NumParts`` < 8. Bounded, not exact: replays (each parked read
       replays at least once; a replay squashed by the set hazard of the fill that woke it is
       offered again, a timing the bank document does not fix: K to 3K + 2) and MSHR-full
       cycles (allocation and release lie pipeline stages inside the bank's ports). Atomics
       and the cycle counter are counted by ``pmu`` from its stimulus; its ECC events are
       compared with the error records read from the queue, which are the design's own reports
       (the stimulus bounds them from below only), so corrected and uncorrected errors have no
       count independent of the design yet. Shown on copies of the RTL (Controller, seed 1,
       not in ``dv/mutants/test_bugs.tsv``): with ``evict`` raised on every allocation
       ``pmu_events`` and ``pmu`` fail; with ``park`` never raised ``pmu_events`` fails and
       ``pmu`` passes.
   * - ``maint_range``
     - Range clean, invalidate and clean-and-invalidate of one line, of ``NumLines + 1`` lines
       (larger than the cache) and of ``4 NumLines`` (only where the cache has at most 1,024
       lines), with every port writing the ranges' outside neighbours meanwhile: lines at both
       ends of the range and spread over it dirty, at most half the ways of a set each; after a
       clean the DRAM image holds the model's data of the inside lines; after an invalidate the
       inside lines read the DRAM content changed behind the cache (not written back, dropped);
       after a clean and invalidate both; the lines just outside are neither written back nor
       dropped (DRAM initial content, reads of the written data by the scoreboard).
   * - ``reg_map``
     - Every register over APB at the top level against the register tables: reset values
       (configuration-dependent ones by their rule), PSLVERR with PRDATA 0 on every word offset
       not in the map and on PADDR[1:0] not zero, PSLVERR on writes to registers without a
       writable field, all ones and a pattern through every read-write field (fields the
       configuration lacks read 0), PSTRB byte selection, write-only fields reading 0, W1C and
       WC registers staying 0, the largest legal set, bank, way and partition values, and every
       PSLVERR rule of "Access rules and errors" that needs no traffic (a failing write changes
       nothing); a scratchpad move of way 0 after taking it out of every partition; every
       register back at its reset value at the end.
   * - ``reg_features``
     - ``WB_ATTR`` on every write-back AW (AWQOS, AWPROT sampled on the manager ports), way-mask
       clean and invalidate (``MNT_WAYS``, PSLVERR with no way, memory image, lines dropped),
       ``SYNC`` after evictions (evicted lines in memory), ``MNT_RESULT`` after a write-back
       answered SLVERR (``ERR``, ``ERR_RESP``, ``ERR_INDEX``, ``MNT_ERR``, ``irq_maint_o``).
   * - ``repl``
     - Replacement order of one full set (tree pseudo-LRU): a line read just before a miss of
       its set is still resident after it (no DRAM read when it is read again), for a line in
       every way in turn; port 0, partition 0, prefetch hint none, one access at a time.
   * - ``pmu_reset``
     - ``PMU_CTRL.ENABLE`` reads 0 after reset; with ``PMU0_EVTSEL`` set to the cycle event and
       no ``PMU_CTRL`` write, counter 0 stays zero for 200 cycles; after ``PMU_CTRL`` = 0x3 it
       advances.
   * - ``mshr_reuse``
     - MSHR match against reused and free entries (``architecture.rst``, "Misses"), slow memory
       (200 to 300 cycles), every bank: batches of ``min(NumMshr, NumWays)`` misses to distinct
       lines of one set, all in flight at once, each with a 4-byte write merge and a second read
       (secondary target), three batches reusing the same entries; the last batch's lines evicted
       by reads of the set one at a time (one entry in use, the others free and still holding
       their old line) and read again one at a time and then together; per bank, a base line read
       together with, for every tag bit, a line one bit apart (bank-select bits adjusted where the
       bit enters the bank hash). Data checked by the scoreboard.
   * - ``poison_partial``
     - A write hit clears poison only as a full-line write (``architecture.rst``, "Poison and
       error containment"): a register-armed double-bit error in one word of a resident line
       (lines in every bank, different words), then writes of 1, 2 and 4 bytes into the word, an
       8-byte write with one strobe low, two 4-byte writes of its halves, a whole write of another
       word, a whole-line write without one byte of the word and an 8-byte write of the whole
       word (the last two cover the line together): after each, a whole-line read answers SLVERR
       on that word's beats only (data of the others checked by the scoreboard); then a full-line
       write: OKAY on every beat with the written data. On a copy of the RTL whose S5 merge keeps
       the poison on a full-line write (``axl_bank_s5``, ``s5_merged_poison = base_poison_i``;
       run by hand, not in ``dv/mutants/test_bugs.tsv``), ``poison_partial`` and ``poison_spm``
       fail at their full-line write steps (Controller, seed 1), and ``tb_axl_bank_ecc_ctl``
       seed 1 fails in ``data_uncorr``, ``poison_repro`` and ``fill_poison``.
   * - ``maint_line``
     - Range maintenance of exactly one line (``MNT_ADDR_END`` inclusive; ``maint.rst``: empty
       only when the end is below the start), at the first and last line of 4 KiB pages and on
       lines of every bank: clean of a dirty line (the DRAM image must differ from the model
       before the command and hold the model's content of the line after its completion),
       clean and invalidate (DRAM holds the data; a later DRAM change behind the cache is read
       back), invalidate of a clean line whose DRAM content changed (the new content is read
       back); each command waited for through ``MNT_STATUS`` (``BUSY``, ``DONE_COUNT``).
   * - ``wr_park``
     - Wait-table stress (``bank.rst``, "Wait table"): every line of the test in two sets of one
       bank (bank ``seed mod NumBanks``; bank hash with the default masks and set index of the
       reference model's address map), ``1.5 NumWays + 2`` lines per set; DRAM latency 100 to
       250 cycles, reordered. Random traffic of every port over those lines only (150
       transactions per port: reads and writes of every size, INCR and WRAP within a line,
       random and single-lane strobes, 80% allocating writes, 8% atomics of every kind, 8%
       exclusive sequences), then 24 storm rounds: on three lines at once, every port sends
       without waiting a whole-line read, a write (random size, INCR or WRAP, full, random or
       single-lane strobes), an AtomicLoad ADD, a second write, an AtomicSwap and a second
       read per line, and port 0 first sends the exclusive write of an exclusive read it
       completed just before; then a read of every line. Data, atomic returns and exclusive
       outcomes checked by the scoreboard. Fails unless the stressed bank's ``obs_park``,
       ``obs_park_behind`` and ``obs_hold`` (a request that had to wait found the table full)
       each fired (``axl_bank_race_mon`` counts them into ``axl_bank_evt_log``); prints the
       counts and ``obs_park_again``. Runs of this revision (``make BUILD=... COVERAGE=0
       build/.../test/<cfg>/wr_park.<seed>.res``, seeds 1 and 2, all passed; new-entry parks,
       of them behind a parked request, parked again, cycles held with the table full):
       Controller 189/52/69/276 and 171/29/85/288 (about 3 s each), smoke point 385/203/139/253
       and 375/204/116/215 (6 to 7 s), Gateway 555/355/171/132 and 537/347/236/142 (7 to 16 s
       on a loaded machine).
       For comparison (``WAIT EVENTS`` lines, seed 1, same builds): Gateway ``random`` 3 to 12
       parks behind per bank and 6 to 29 hold cycles, ``backpressure`` 5 to 19 and 33 to 86;
       on Controller ``random`` already holds the two-entry table 1,209 cycles (29 parks
       behind). On a copy of the RTL whose wait table stores the inverted write data in its
       last entry (seed 1, not in ``dv/mutants/test_bugs.tsv``) ``wr_park`` fails with data
       mismatches on Controller and the smoke point; so do ``random`` and ``random_amo`` (and
       ``backpressure`` on the smoke point), while ``pmu_events`` (Controller) passes: the
       fault is not one that only this test finds.
   * - ``excl_spm``
     - Exclusive accesses to the scratchpad window as to cacheable memory (``architecture.rst``,
       "Exclusive accesses", scratchpad rule; error table, failed exclusive write): half the
       ways given to the scratchpad, every line used written first; per port an exclusive read
       of one word, half a line and a whole line (EXOKAY on every beat) and its exclusive write
       (EXOKAY, performed); an exclusive write after a one-byte write from another port or ID
       (OKAY, memory keeps the other write), and once more (OKAY); a lone exclusive write of a
       word and of a line (OKAY, nothing written); an LDXR/STXR-style retry loop of every port
       incrementing one scratchpad counter (each increment must pass within 64 attempts; the
       counter ends at the number of increments); every line read back by the scoreboard.
   * - ``poison_merge``
     - One poison rule on the hit and the MSHR path (``architecture.rst``, "Poison and error
       containment"): writes with strobes 0x8b and 0xf5 to one poisoned word, as two hits on a
       resident line (poison by register-armed double-bit injection) and as a write-allocate
       miss plus a write merged into its MSHR before the fill (poison from the DRAM model on
       RUSER, 400-cycle memory; both B within half the latency, else the case counts as not
       reached and the test fails when none is): afterwards a whole-line read answers SLVERR on
       that word's beat only (data of the other beats by the scoreboard).
   * - ``poison_repair``
     - A full-line write ends the poison of a line and queues no error record (``architecture.rst``,
       "Poison and error containment"; registers document, "Error handling"): a poisoned word
       (register-armed double-bit injection, or poison on RUSER from the DRAM model) repaired by
       a full-line write hit, a passing exclusive full-line write, a full-line write merged into
       the line's MSHR before its refill, a full-line write miss, and in the scratchpad by a
       plain and an exclusive full-line write; each write answered OKAY (EXOKAY), the queue
       holding exactly the records of the reads of the poisoned word, later reads OKAY with the
       written data and no record.
   * - ``inj_tag_miss``
     - Register-armed tag injections (``TAG``, bit below 20, ``AT_SETWAY`` 0 and 1) carried by a
       line allocation (full-line write miss or read miss, way forced by a one-way
       ``PART_WAYS0``): ``INJ_DONE``, then a read or a scrub pass must queue one corrected tag
       record (kind 0, the line's bank and way); a double-bit one, one or two tag-lost records
       (kind 7); data by the scoreboard (dirty data of a lost tag may read memory's).
   * - ``maint_clean_wb``
     - A maintenance command completes only after the write-backs it covers reached memory
       (``architecture.rst``, "Maintenance barrier and way-mask commands"): DRAM model with W
       ready 1% of cycles and B delayed at random; the cycle at which a written 8-byte value
       appears in the DRAM model's memory (applied when B is presented) against the first
       ``MNT_STATUS`` read whose ``DONE_COUNT`` includes the command. Cases: a set/way CLEAN of
       a set whose dirty line was just evicted (write-back in flight, checked; ``PART_WAYS0``
       holds the set's last way alone while the line is written and its set read, so that the
       first read evicts it); set/way CLEANs of every way of a dirty line's set then a
       CLEAN_INVAL by address (line read back; the line is allocated in the set's last way,
       ``PART_WAYS0`` holding that way alone while it is written, so that the CLEAN_INVAL enters
       the command queue while the write-back is in flight); two cleans of one dirty line in a
       row, by address and by set and way. Trial k of each case uses bank (3 k) mod
       ``NumBanks`` (both manager ports on Gateway). A case whose write-back was already in
       memory is not counted; each case must be reached once.
   * - ``excl_plain_read``
     - A plain read neither takes nor refreshes a reservation: eight IDs of a port reserve a
       line each, another port writes every line, every line is read plainly with every one of
       the eight IDs and by another port, then each exclusive write must answer OKAY; a
       reservation of L survives plain reads of another line with its ID and of L with another
       ID (EXOKAY), and an ID that read M only plainly fails its exclusive write of M; an ID that
       never read exclusively fails. Data by the scoreboard.
   * - ``amo_err``
     - Error responses to atomics beat by beat and on B (error table): AtomicStore ADD,
       AtomicLoad ADD, AtomicLoad UMAX big-endian, AtomicSwap and AtomicCompare to lines of
       SLVERR and DECERR DRAM read-error ranges (failed refill: every R beat and B carry the
       range's response), to the poisoned word of a resident line (SLVERR on R and B, nothing
       written) and to another word of it (OKAY, old data by the scoreboard; the line then reads
       SLVERR on the poisoned word only), and to a word poisoned in the DRAM model (atomic miss:
       SLVERR). Not covered: an atomic with no cacheable way, which the register rules do not
       let the top reach.
   * - ``reg_fields``
     - Every read-write field with values that differ from its neighbours' (``registers.rst``):
       a walking one and a walking zero over the write mask of every plain read-write register
       (reg_map's map), each read back; PF_CTRL and PF_DEPTH with two settings whose fields all
       differ; a walking one in each field of MNT_SETWAY, INJ_SETWAY and INJ_CTRL (ARM = 0)
       within the configuration's limits; MNT_PART with each partition; MNT_CMD (GO = 0) with
       four OP and SCOPE pairs; every PART_WAYSn a different single way at once, rotated through
       the ways; each way alone in SPM_WAYS. Everything back at its reset value at the end.
   * - ``pf_age``
     - The stream table's age saturation (``pf.rst``, "State" and "Depth and budget rules"),
       counted with the issued-prefetch performance counter (event 16): per case the
       prefetcher is switched off and on, a stream is opened by a demand read of line 0 of a
       fresh page and confirmed with stride 2 by a read of line 2 ``gap`` cycles later; the
       counter must read ``1 + min(MaxDepth, 1 + floor(160 / min(gap, 255)))``. Gaps 270, 300,
       400 and 700 cycles (saturated age: two prefetches) and 100 and 130 (three). Before the
       first case one line of each bank is read with hint none and answered, so that no demand
       read waits out a bank's reset sweep (which would bring the two reads together).

Runs of the ordering, exclusive, atomic, acceptance and error-containment tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run before the bank, front-end, ECC and register units of the revision landed
(testbench built per configuration with the Makefile's test options, ``make
BUILD=... build/.../test/<cfg>/<test>.<seed>.res`` or ``dv/scripts/run_test.sh`` on the same
binary), seed 1 of every line of ``tests_smoke.list``, ``tests_controller.list`` and
``tests_gateway.list``:

- Every test that passed before passes under the new scoreboard rules except ``exclusives``
  (all three configurations: two exclusive writes to one line both passed). Also run and
  passing: smoke random 2 and 3, random_amo 3 and 4, backpressure 2, reset 2, races 2,
  rand_init 2, maint 2, spm 2; Controller random 3, random_amo 2 and 3, reset 2,
  backpressure 2, maint 2.
- ``id_order`` and ``excl_clear`` pass on the three configurations; ``excl_random`` passes on
  smoke seed 1, fails on smoke seeds 2 and 3, Controller and Gateway.
- The tests that fail in the full ``make test`` and their reasons: ``known_issues.rst``
  ("Failing tests"). ``spm_cross`` is in no list (no configuration has 2 KiB scratchpad
  slots) and was not run.
- ``excl_race_id``, ``excl_race_port``, ``outstanding``, ``amo_be``, ``wlast``,
  ``poison_spm``, ``poison_flip``, ``poison_evict`` and ``inj_random`` run on the three
  configurations (failures, if any, in ``known_issues.rst``, "Failing tests"). ``spm_cross`` runs on ``spm2k`` (``make test``; see the known issues for its
  result).

Register block unit test
------------------------

``dv/unit/regs/tb_axl_regs.sv`` (``make BUILD=... build/.../test/unit/tb_axl_regs.N.res``,
seeds 1 to 3 in ``dv/unit/unit_tests.list``) tests ``axl_regs`` of register map 2.0 at its
ports: APB4 on one side, the core-side inputs and outputs (``csr_o``, error records,
``inj_o``/``inj_done``, performance events, the maintenance command interface, ``idle_i``,
the interrupts) on the other. Three instances run the same tests on their own clock pairs:
Gateway (``clk_i`` 500 MHz, ``pclk_i`` 100 MHz), Controller (``clk_i`` slower than
``pclk_i``, unrelated) and the smoke point (3.5 : 1). No internal signal of the design is read
or driven. One task per file (``tb_axl_regs_t_<test>.svh``) in ``tb_axl_regs_env.sv``.

Source of expected values
  The register map (offsets, array and register-file expansion, field positions and widths,
  access types RO, RW, W1C (``oneToClear``), WC (``clear``), WO, and reset values) is read at
  run time from the IP-XACT export ``rtl/regs/axl_l2c_regs.xml`` by ``tb_axl_regs_map.svh``;
  a file that cannot be read or parsed fails the test. That file is written by PeakRDL-ipxact
  from the SystemRDL description. The RTL decodes offsets and fields through
  ``axl_regs_map_pkg``, which the project's own generator (``axl_regs_gen.py``) writes from the
  same description, so neither the RTL decode nor that generator is used for an expected
  value. The access rules, the ``PSLVERR`` table, the configuration-dependent reset values and
  absent bits, and every behaviour below are written from ``registers.rst``; in the Gateway
  configuration the test also checks that its configuration rules give the IP-XACT reset
  values. The error queue, the corrected-error counts, the performance counters, occupancy
  and the maintenance completion count come from models in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What is checked
   * - ``t_access``
     - Reset value of every register; every word offset of the 4 KiB window that is not in the
       map (read; one in eight also written) and every misaligned address of every register
       answer ``PSLVERR`` with ``PRDATA`` = 0 and change nothing; writes to the registers
       without a writable field fail (and that set equals the table's list); directed
       boundaries of the ``PSLVERR`` table (``SCRUB_INTERVAL``, ``PF_CTRL``, ``PF_DEPTH``,
       ``PART_WAYSn``, ``SPM_WAYS`` overlap, ``MNT_CMD`` OP and SCOPE, ``MNT_SETWAY``,
       ``MNT_PART``, ``INJ_SETWAY``); ``PART_WAYSn`` of absent partitions ignore writes without
       error; then 40 random writes per writable register with random byte strobes (zero
       included), each predicted by a shadow of RW, RO, W1C, WC and WO fields, reserved and
       absent bits and the value rules of the table, and read back; no ``inj_o`` strobe and no
       command without ``ARM``/``GO``.
   * - ``t_errq``
     - Four records in arrival order; head registers (``ERR_STATUS`` fields, ``ERR_ADDR_*``,
       ``ERR_MISC`` with ``BANK`` the reporting interface); release order; overflow: lost
       records counted in ``ERR_LOST``, ``OF`` on the newest queued record, ``ERR_OVF``;
       records of one cycle in bank order, overflow inside one cycle; a bank's ``ovf`` flag;
       ``ERR_CORR``/``ERR_UNCORR`` for queued and lost records; ``irq_err_o`` level; clear of
       ``IRQ_STATUS`` before release keeps the interrupt of a record arriving in between,
       release before clear loses it (the document's statement).
   * - ``t_ce``
     - ``ERR_CE_COUNTk`` counts kinds 0 and 2 of bank k only, queued or lost; any write clears;
       threshold 0 never raises ``CE_THRESH``; threshold 3 raises it once, again only after
       the count is cleared; ``irq_err_o``; saturation of the count and of ``ERR_LOST`` at
       0xFFFF (65,540 records).
   * - ``t_inj``
     - Refused arms (``BANK``, ``BITPOS`` 72, 71 with ``DBL``) give no strobe; six arms with
       random fields (boundaries 71 and 70 with ``DBL`` included): exactly one ``inj_o.valid``
       cycle with the written fields and ``INJ_SETWAY``; ``PENDING``; a second arm fails;
       ``inj_done`` of the bank: ``PENDING`` clear, ``DONE``, ``INJ_DONE``, ``irq_err_o``;
       ``DONE`` W1C.
   * - ``t_pmu``
     - Three rounds of eight counters with random events and requester and partition filters
       (every event class, 17 to 31 included) against random events of every bank and the
       prefetch strobe, counted by the model; the cycle event within the bounds given by the
       enable and disable writes; nothing counted while disabled; ``RESET``; LO then HI.
       Occupancy: random installs and departures per partition, not gated by ``ENABLE`` and not
       cleared by ``RESET``, then back to zero.
   * - ``t_mnt``
     - Refused ``GO`` (way mask 0, range end below start, OP 3, SCOPE 6); every scope (range,
       set and way, partition, whole cache, way mask, barrier): one command, built at ``GO``
       from the operand registers; ``BUSY``, ``DONE_COUNT``, ``MNT_DONE``, ``irq_maint_o``;
       ``MNT_RESULT``: ``RESP`` of the last completion, the first error kept with its index,
       cleared by writing ``ERR``; held command (``QUEUE_FULL``, second ``GO`` refused,
       unchanged while operands change); two commands completed in order.
   * - ``t_drain``
     - Partition drain: ``DRAIN_BUSY`` until every bank has been idle once, ``SPM_WAYS``
       refused meanwhile, ``DRAIN_DONE``; ``SPM_WAYS`` refused on overlap and on
       ``QUEUE_FULL``; ways entering (behind a software command in the engine): new mask read
       at once, one clean and invalidate by way mask of exactly the added ways,
       ``csr_o.spm_ways`` unchanged until the cycle after that command's completion,
       ``SPM_DRAIN``, refusals of ``SPM_WAYS``, ``SPM_BASE_*``, ``GO`` and partition masks on
       the new ways, ``DRAIN_DONE`` (``irq_maint_o``) 3 to 8 cycles after the completion,
       ``MNT_RESULT.HW``, ``DONE_COUNT``; a way leaving (in effect before ``PREADY``, no
       command); a way entering with a failing drain (``MNT_ERR``, ways still enter).
   * - ``t_reset_core``, ``t_reset_apb``, ``t_reset_apb_next``
     - Core domain reset alone under a read at 12 delays: the read answers or stalls (the
       document does not say which; a stall is recovered with ``presetn_i`` and counted in the
       log); the next accesses are correct and the core registers have their reset values. APB
       domain reset alone under a read at 12 delays, the next access 60 cycles after the reset
       (``t_reset_apb``) or 3 cycles after it (``t_reset_apb_next``, run last, when every
       instance has finished the other tests): the next accesses return their own data
       ("the next access is not corrupted"); core registers kept.

Not checked: an event in the same ``clk_i`` cycle as the clear of its ``IRQ_STATUS`` bit, and
a record in the cycle of an ``ERR_CE_COUNTk`` clear (the cycle of an APB write's execution is not
visible at the ports); the 48-bit wrap, ``PMU_OVF`` and the carries at bits 24 and 32 (the map
has no preload; a count to 2^24 takes 2^22 cycles on four banks, about five minutes of this
simulation, and to 2^32 2^30 cycles); the access latency table of
``registers.rst`` (the test prints the range of cycles per access as a ``PERF`` line but does
not check it).
Unit tests
----------

The runs are the lines of ``dv/unit/unit_tests.list`` (``make test``; one run is
``build/<build>/test/unit/<tb>.<seed>.res``). Each bench has one top per configuration
(``_gw``, ``_ctl``, ``_smoke``) around a shared body; the expected values come from the bench's
own models written from the unit documents, never from the design.

Clock-gated register group (``tb_axl_cg_reg``, ``dv/unit/common/``)
  Four instances of ``axl_cg_reg``: 77 bits and 8 bits with ``MinGateW`` 8 (gated form), 3 bits
  and 1 bit (enable form, below ``MinGateW``). Each has its own random ``en_i`` and ``d_i``,
  changed 3 or 7 steps into either half period, so that changes while the clock is high are
  exercised. A model takes ``en_i`` and ``d_i`` as they stand at the rising edge; ``q_o`` is
  compared with it at every time step away from the clock and input edges once the instance
  has loaded a value (no reset). Loads and holds are counted per instance and must each be at
  least a fifth of the 10,000 cycles. Shown on copies of the cell (seed 1, not in
  ``dv/mutants/``): a gate without the enable latch (``clk & en``), an enable form that ignores
  ``en_i`` and a gated form that loads on the falling edge each fail the bench.

Scan test mode of the clock gates (``tb_axl_test_mode_gate``, ``dv/unit/common/``)
  From the integration guide's "Test and DFT" table: ``axl_clk_gate`` with ``test_en_i`` on the
  test mode, an ``axl_cg_reg`` of 8 bits (gated form) and one of 2 bits (enable form), all on one
  random ``en_i`` (high in about a fifth of the cycles) and ``d_i``. Three phases of 3,000
  cycles: test mode off, on (set in a low phase and held), off. ``clk_o`` against
  ``clk_i`` and the enable latched in the low phase (in test mode: every high phase passes),
  at every time step away from the edges; each register after every rising edge against the
  cell's rule (gated form: loads at every edge in test mode; enable form: only with ``en_i``).
  Fails unless the gated register loaded without ``en_i`` in at least half of the test-mode
  cycles. The cells are connected with ``.*`` to signals named as their ports, so the bench also
  builds on an RTL without ``test_mode_i``: on such an RTL (this branch before the test-mode
  ports) it fails at the first test-mode edge ("cg_reg 8 bits (gated form): q_o bd, expected 10
  (test mode 1, en 0)", seed 1); on a copy of the cells with ``test_mode_i`` added as the guide
  specifies (not committed) and on the test-mode RTL written beside it (built with Verilator
  directly) it passed seeds 1 and 2.

Scan test mode of the reset synchronizer (``tb_axl_test_mode_rst``, ``dv/unit/common/``)
  ``axl_rst_sync`` with 2 and 3 stages, ``rst_ni`` pulses at random points (shorter than a
  period included), 300 per phase: test mode off (the synchronized model), on with the clock
  running, on with the clock stopped (``rst_no = rst_ni`` at every step, no clock needed), off
  again; test mode changes only while ``rst_ni`` is low. Connected with ``.*`` as above: on an
  RTL without ``test_mode_i`` it fails at the first release in test mode ("rst_sync 0: rst_no 0,
  expected 1 (test mode 1, rst_ni 1, 0 edges)", seed 1); on the copy with the bypass as specified
  and on the test-mode RTL written beside it it passed seeds 1 and 2.

RAM-backed FIFO (``tb_axl_fifo_ram``, ``dv/unit/common/``)
  Four instances of ``axl_fifo_ram`` (``Width`` x ``Depth``: 16 x 2, 70 x 5, 9 x 16, 32 x 100)
  against a queue model, every cycle: ``count_o``, ``out_valid_o = count != 0``, ``in_ready_o
  = count < Depth`` (no push when full, even in the cycle of a pop), the head equal to the
  oldest entry whenever ``out_valid_o`` is high and kept while it is not popped, a push into an
  empty FIFO not visible in its own cycle. Inside each cycle ``in_valid_i`` and ``out_ready_i``
  are first driven low and then to their values; no output may change. Phases of random length
  (up to ``3 Depth + 200`` cycles, so the deep instance stays full and empty for long runs):
  fill, drain, balanced, saturated, stalled, starved; a flush at random (0.4% of the cycles,
  also with a push and with a pop in the cycle, dropping both); four asynchronous resets under
  traffic. In a saturated phase (``in_valid_i`` and ``out_ready_i`` high) every cycle after the
  first must push and pop. The run fails unless each instance popped at least 10,000 entries,
  had 1,000 saturated cycles, pushed and popped together at every fill level from 1 to
  ``Depth - 1``, pushed into an empty and popped a full FIFO, and flushed with a push and with
  a pop. 80,000 cycles.

Crossbar input side (``tb_axl_xbar_voq``, ``dv/unit/xbar/``)
  Three instances of ``axl_xbar_voq`` (``xbar.rst``, "Queues per requester"): 4 banks with a
  16-entry buffer and data (a Gateway port), 2 banks with 8 entries and data (a smoke-point
  port), 4 banks with 8 entries without data (the Gateway prefetcher). A model of one queue per
  bank in acceptance order checks, every cycle: every accepted request reaches its bank once,
  unchanged (the header, and the data of an operation with data), in acceptance order, and none
  is left after a final drain; ``in_ready_o`` against the rule both ways (fewer than
  ``BufDepth`` requests stored at the start of the cycle and, for an operation with data, none
  of the requester's waiting for that bank); a request whose bank has nothing waiting is
  presented in the cycle it is offered; a presented head stays until it is taken; ``in_ready_o``
  and ``out_valid_o`` do not change when ``out_ready_i`` changes within the cycle. Stimulus in
  phases: random bank readiness, one or two banks nearly stalled for 200 to 800 cycles, every
  bank stalled, every bank ready, a nearly idle input; three resets under traffic, each with
  requests stored. The run fails unless each instance counted at least 200 requests accepted
  for and delivered at other banks while a stalled bank held requests and the buffer had room,
  and reached a full buffer, one bank holding more than half of the entries, several takes in
  one cycle, an operation with data refused for its slot while the buffer had room, and
  operations with data passed through and stored. 20,000 cycles. Ten faults planted one at a
  time in copies of the RTL, built with ``AXL_ASSERT_OFF`` (the RTL's own assertions left
  out), each failed seeds 1 and 2: an order queue that pushes to another bank, entries not
  released when two banks take in one cycle, a released entry kept busy, acceptance by a
  per-bank full flag, an input that passes its bank's waiting requests, a data slot never
  freed, the slot's data on every head, an entry written by a refused request, acceptance that
  waits for the bank's take, and acceptance only while no other bank has requests waiting.

Bank (``tb_axl_bank_*``, ``dv/unit/bank/tb_axl_bank_body.sv``)
  Both bank benches share the instance (``tb_axl_bank_dut.svh``) and the memory side
  (``tb_axl_bank_mem.svh``): a DRAM model on the fill beat interface (``mem_mgr.rst``, "Fill
  beat interface") that returns each refill as beats in WRAP order from the critical beat, after
  a random latency, with random gaps between beats and idle cycles, beats of different MSHRs
  interleaved at random or refills returned whole in order, each beat with its own RRESP (merged
  over the refill's beats so far) and poison flags. Random traffic against byte-accurate
  reference memories (``bank.rst``), with backpressure profiles, a reset under traffic and a
  phase with refill errors (SLVERR or DECERR on one to all beats of a refill) and write-back
  errors; reads carry ``need_words`` (the whole line, or a run of words from the read's offset)
  and are checked in those words. A read accepted after its line's refill was handed over is
  answered only after that refill's last beat (a target after the primary is answered after the
  FILL); a read answered with an error is either a target of a refill that failed with that
  response, or the primary of a refill of its line handed over after its acceptance, answered
  with the response merged over a prefix of that refill's beats (its critical-beat answer); the
  bench keeps every completed refill of a line that an outstanding read may be the primary of,
  in order, since the response backpressure can hold that answer past newer refills of the line;
  every request is answered within 20,000 cycles of its acceptance (no lost target); the
  stimulus interleaves beats of two refills. A clean or
  clean-and-invalidate may answer SLVERR or DECERR only when a write-back of its line (of its
  set, by set and way) handed over after its acceptance was acknowledged with that response
  (S3 action MRSP); INVAL always answers OKAY. Directed checks on a quiet bank:

  - maintenance semantics by address, set and way, partition; a clean and a clean-and-invalidate
    of a dirty line whose write-back is acknowledged with an error answer after that
    acknowledgement with its response; a clean of an absent line whose newest data is in the
    write-back buffer (a write around the cache) answers after that write-back's
    acknowledgement; a SYNC answers after the acknowledgements of the write-backs before it,
    OKAY after OKAY ones, the error after an erroneous one;
  - prefetch drop rule (``csr_i.pf_mshr_reserve``): reserve ``NumMshr`` drops
    (``rsp.pf_drop = 1``, no refill); ``NumMshr - 1`` on an idle bank allocates; ``NumMshr - 1``
    with one demand miss in flight drops; a prefetch of a resident line is not dropped;
  - exclusives (architecture, "Exclusive accesses"): the exclusive read sets the reservation
    (``rsp.exokay``) on a miss; the exclusive write passes and writes, a second one fails and
    writes nothing; a write from another source clears the reservation; of two competing
    exclusive writes only the first passes; a reservation of another line does not pass;
    an invalidation is not a write, and the exclusive write then passes as an allocation;
    the data of every case is read back;
  - wait table: behind each waiting case of the S3 table (a write to a line with a read miss in
    flight, an atomic miss, the fifth secondary read target, a full MSHR file, a full
    write-back buffer with slow acknowledgements) a read hit of another resident line is
    answered within 20 cycles of its acceptance while the waiting request is still unanswered;
  - read-hit latency and throughput, back-to-back atomics, an atomic miss;
  - early restart (``tb_axl_bank_t_restart.svh``), beats 24 cycles apart: a read miss is
    answered 1 to 6 cycles after the beat of its last needed word (``CritLatMin``,
    ``CritLatMax``) and before the line's last beat when that beat holds none of its words;
    needed words: the critical beat's, one word, the critical beat and the next, the whole line,
    a word of the beat before the critical one (last to arrive), back-to-back beats; a primary
    with two secondary read targets and a third read accepted after the primary's answer, all
    three answered after the last beat; a read answered before the last beat of its refill is
    the only one, at the refill's critical offset, accepted before the refill, after the beats
    of its words, with the response merged over the beats before it;
  - merged write bytes win over refill beats (``tb_axl_bank_t_fill_merge.svh``): a partial
    write allocates, a second one is accepted and the beats start 0 to 11 cycles after it (a
    third write between beats in half the cases); the read after the install returns every
    written byte, one refill;
  - failed refills (``tb_axl_bank_t_fill_err.svh``): SLVERR on the critical beat, DECERR on
    the last, SLVERR then DECERR, with a primary and two secondary reads: the secondary targets
    get the merged response, the primary too unless its beat came before the error; no
    write-back; the next read refills and answers OKAY. A partial write's MSHR with a read
    target and every beat DECERR: the read gets DECERR, one write-back of exactly the write's
    bytes and strobes.

Bank ECC (``tb_axl_bank_ecc_*``, ``dv/unit/bank/tb_axl_bank_ecc_body.sv``)
  Errors are planted in the tag and data RAM models or injected through ``inj_i``; the model
  keeps poison per 64-bit word (``bank.rst``, "Errors"): reads answer OKAY with ``rsp.poison``
  naming the poisoned words (the other words' data checked), only a full-line write (all 64
  strobes of one request) clears poison (``architecture.rst``, "Poison and error containment"),
  an atomic on a poisoned operand word answers SLVERR and writes nothing, one on a clean
  word is performed. Tests: ``stored_format``; ``data_corr``; ``tag_corr``; ``tag_uncorr``
  (``AXL_ERR_TAG_LOST`` with set and way, the way refilled); ``data_uncorr`` (the word stored
  again with the poison mark, check bits XOR ``0x49``; partial write, full-line write, atomics on
  the clean and on the poisoned word, invalidation); ``poison_repro`` (a scratchpad line with
  word 5 poisoned, written in word 2, then word 0, then all of word 5, still names word 5 and
  is repaired by a full-line write; a cache line with word 5 poisoned, a 4-byte write hit and a single-bit upset
  of word 0 still names word 5, as after one more upset of word 5 itself); ``victim``
  (``wb.poison`` names the uncorrectable word of a dirty victim); ``err_queue`` (eight back-to-back
  read hits, each line with a word stored with the poison mark and its set with a double-bit
  error in another way's entry, so that each read gives an S4 ``AXL_ERR_TAG_LOST`` and an S5
  ``AXL_ERR_DATA_UNCORR`` record with no tag write or merge buffer entry, read ``i``'s tag
  record in the cycle of read ``i - 1``'s data record, while held write-back acknowledgements
  answered SLVERR are released one per cycle (``AXL_ERR_MEM_WRITE``): records plus drops
  account for the errors, at least one drop (the test fails without one), a record in each of
  the four cycles after the first drop, ``ovf`` on the first record seen two cycles or more
  after each drop and on no other (the one seen the cycle after the drop may carry it), the
  records seen a subsequence of the arrival order with their fields; then each read alone
  gives exactly its two records, and the planted errors are removed); ``inj`` (single and
  double data-bit injection at a set and way with one ``inj_done_o`` pulse each, the
  corrected or poisoned word and its record; a tag-bit injection; a command for another bank
  ignored); ``inj_drain`` (a single-bit data injection armed, at a set and way or not, drawn
  at random, and a merge-buffer drain of its line's entry that meets, in its own cycle, a write
  merge or an atomic's line at S5, an atomic's word at S6, a drop of the entry by an INVAL or an
  eviction at S5, or an INVAL of its way at S4: the drain leaves the injection armed, which
  fires at the entry's next drain or at the way's next install, with the stored codeword and the
  next read's record checked; each case fails when its coincidence does not happen);
  ``scrub``; ``scrub_traffic``; ``scrub_progress`` (the scrubber's walk seen through
  its records only: clean lines placed by partition way masks at the first and last set at both
  ends of the ways and at the set of each single set-index bit, a single-bit data error
  planted in each; one pass at interval 2 must report each once, in walk order of {set, way}
  with at most one wrap, and correct it in place; the errors planted again are found by the
  next pass. On a copy of the RTL whose walk wraps one position early, never visiting the last
  way of the last set (``axl_scrub``, ``pos_q == PosLast - PosOne``; run by hand on
  ``tb_axl_bank_ecc_ctl``, seed 1, not in ``dv/mutants/test_bugs.tsv``), ``scrub_progress``
  fails at both passes while ``scrub`` and ``scrub_traffic`` pass); ``spm_move``;
  ``fill_poison`` (one or two words poisoned on their refill beats: the read answers OKAY with
  ``rsp.poison`` naming them, one ``AXL_ERR_MEM_READ`` record from the fill naming the first, each
  word stored with the poison mark; a second read reports ``AXL_ERR_DATA_UNCORR``; a write hit
  of a whole poisoned word and two write hits that together cover the line leave every word
  poisoned and marked; a full-line write hit clears them and stores plain check bits; at an
  MSHR install: a partial write allocating the line that covers one poisoned word whole and
  one in part, and two partial writes sent back to back that cover a poisoned word together,
  leave every word poisoned, with one ``AXL_ERR_MEM_READ`` record naming the first; a partial
  write followed back to back by a full-line write installs no poison; a full-line write miss
  allocates without a refill and installs no poison; the clean-and-invalidate of each dirty
  line reports ``AXL_ERR_WB_UNCORR`` while a poisoned word is left); the final comparison with
  memory. The memory returns poison only for the words ``fill_poison`` plants.

Prefetcher (``tb_axl_pf_*``, ``dv/unit/pf/tb_axl_pf_body.sv``)
  Written from ``pf.rst``: the bench drives the banks' events and free counts and answers the
  prefetches. Always on: request fields, stability, tags and slots (never above the budget in
  use; a tag is reused only by the re-issue of its dropped line), no line twice in flight, the
  per-bank credits (outstanding at most ``NumMshr - pf_mshr_reserve``; nothing to a bank whose
  free count has been at or below the reserve for four cycles), no request into the scratchpad
  window, no request outside the pages of the events sent and the page after each (``pf.rst``,
  "Page and window rule"), with the part and hint of that page's events,
  ``pmu_pf_issued_o`` in the cycle after every handshake and only then. Directed, exact sets of lines (as
  positions from line 0 of the stream's first page, so that lines of the pages after count):
  the first miss issues its next line within 12 cycles and nothing more (nothing on the page's
  last line: a stream that is not confirmed stays in its page); ascending streams confirmed at
  gaps 29, 45 and 100 cycles issue the start depth
  ``min(MaxDepth, 1 + floor(160 / gap))`` of run-ahead; a descending and a stride-3 stream; the
  page end (a stream confirmed at line 59 runs ahead to line 1 of the page after; one confirmed
  at line 63, whose first miss stopped at its page end, goes on to line 5 of the page after;
  one confirmed at line 59 whose page after is the scratchpad window's first stops at line 63);
  a stream whose demand hits run from line 50 of its page to line 10 of the page two pages on
  (before the demand leaves the first page the prefetches have reached 63 plus the start depth;
  after it, every line up to the last demand line plus the depth is issued once, none skipped);
  the window,
  ``pf_part_enable``, the hint NONE and ``pf_enable`` low issue nothing; a
  budget of three slots with held answers issues three; the credits with held answers and the
  free-count rule; a dropped line is issued again under its tag, once; an in-flight hit ahead of
  the demand pointer raises the depth by one (two new lines), a second one on the same line
  raises nothing (run twice: early and after the budget, credit and drop checks).
  Not covered by this bench: random traffic, intake drops, a reset under traffic, a CONT whose
  prefetch pointer had not crossed (held by a credit or a slot at the page end), a change of
  ``spm_base`` while a stream runs ahead, retraining, the donor, the aggressive hint (and its
  crossing from the page's last line), stream replacement under
  ``pf_streams`` and ``pf_max_depth`` below the configuration's maximum.

List prefetcher (``tb_axl_lpf_*``, ``dv/unit/lpf/tb_axl_lpf_body.sv``)
  Written from ``lpf.rst``; the expected values come from the reference model of one engine
  (``dv/model/axl_ref_lpf.svh``: state, mode, buffer select, flags, positions and counts, the
  list replayed as the reader rules decode it, the match pointer, the record line and the list
  writes it owes) and from the list memory (``dv/model/axl_ref_lpf_mem.svh``: lines by address,
  injected answers per line, a log of every list access with its place, DRAM or scratchpad
  window). The bench drives the banks' events from the bank each line hashes to, the free
  counts, the commands and the configuration, and plays the cache for its demand accesses: a
  line the unit prefetched and the bench answered gives ``PF_HIT`` at its next demand access,
  one still outstanding ``INFLIGHT_HIT``, any other ``DEMAND_MISS``. It takes the unit's
  requests under a ready profile (80%) and answers each after 8 to 40 cycles, in any order.
  Always on: request fields (source, tag layout, op by placement, address, partition, hint,
  QoS, AxPROT and allocate of list accesses, scratchpad bank and way, full strobes and data of
  list writes, every other field zero; a prefetch's AxPROT is not stated by the specification
  and not checked), stability until taken, no tag reused in flight, at most ``PfSlots``
  prefetches in flight per engine, the credit rule over all engines, ``rsp_ready_o`` high;
  list writes in line order with the exact line image the model owes (entries, count, end
  mark, zero bytes); list reads in line order from the start line, below ``len`` and at most one
  line past the end line; prefetches in list order, each entry at most once, below ``m +
  depth``, passing over only entries skipped by a match or in the scratchpad window, never an
  entry skipped by a match, never past the end; no prefetch or list read after PAUSE, STOP or
  an error (four cycles' allowance for a request already on its way), no list write after an
  error; the E2 strobes of every event (``rec``, ``match``, ``match_miss``, ``pf_useful``,
  ``pf_late``) in event order, three to eleven cycles after it; ``pf_issued``, ``list_rd``,
  ``list_wr`` exactly on the handshakes, ``pf_dropped`` in the cycle of the ``pf_drop`` answer
  or the next; ``evt_drop`` never (the bench's pace stays within the intake queue).
  At each quiet point (nothing in flight, ``busy`` clear, no entry left that the model says
  may still be prefetched, 16 cycles in a row) the status against the model: ``state``,
  ``mode``, ``sel``, ``play_end``, ``rec_ovf``, ``rec_line``, ``rec_count``, ``refused``,
  ``err`` and ``err_line``, the saved position in ``PAUSED``, ``ready`` in a replay in
  ``RUN``, no list write still owed. List read errors count when the engine's status shows
  ``ERROR`` (the unpacker reaches the line in list order): the model then takes the error of
  the lowest list line answered with one; ``ERROR`` without such an answer fails. Commands are
  given once the engine's events already sent are past E2.
  Cases (``+lpf_case=NAME`` runs one): ``reset_values`` (the whole status zero); ``refusals``
  (RESUME and PAUSE in ``IDLE``, STOP in ``IDLE`` taken; START with mode ``RSVD``, a port at
  ``NumPorts`` where there is one, mode reported before port, window high below low, a window
  of ``WinMaxPages + 1`` pages, one of exactly ``WinMaxPages`` taken as far as the length, a
  length of zero, the record buffer of ``REPLAY_RECORD`` of length zero, the unused buffer of
  length zero taken, START, RESTORE and RESUME in ``RUN``, an unaligned base, length reported
  before alignment, buffers across the scratchpad window's start and end, past the end of the
  map, and one ending at the map's last line taken, with its empty end line written; RESTORE
  with ``play_line`` at ``len`` and with ``rec_line`` beyond ``len`` refused, at the last lines
  taken);
  ``filter`` (another port, another partition with the partition bound, the other hints, a
  write, pages above and below the window, kind ``RSVD``, a source that is not a port, events
  while ``IDLE``); ``record_format`` (0, 1, 20, 21, 22, 42, 43 and 64 entries, a one-line list
  filled by 21, an overflow of a two-line list by 50 entries, 60 entries one per cycle);
  ``pause_record`` (PAUSE writes the open line without end, events while paused discarded, the
  list with a short line replays); ``replay_depth`` (depths 0, 1, 5, 16 and 31, skips of 1 to
  7 entries, an access eight or more ahead and one in the window but not in the list);
  ``ready`` (clear while the list reads are held, set after; a three-entry list; an empty
  list); ``spm`` (the list in the scratchpad window: SPM_WRITE and SPM_READ with the slot's bank
  and way, no list access toward DRAM; entries whose lines are in the window skipped);
  ``save_restore`` (a ``REPLAY_RECORD`` pass paused after 37 of 90 accesses, its saved fields
  restored into another engine bound alike, resumed and run to the end); ``pf_answers`` (half
  the prefetches answered ``pf_drop``: counted, not issued again; prefetches answered SLVERR and
  DECERR: no engine error); ``credit`` (every bank at its reserve: no prefetch in 200 cycles,
  then all of them; reserve 0); ``errors`` (list read SLVERR on line 1 and DECERR on line 0
  while another engine replays, a poisoned list read, list writes answered SLVERR and DECERR,
  headers with count 22, 0 without end and 31 with bits 6:5 set, a list in a scratchpad slot
  beyond the ways for a replay and for a record pass; START from ``ERROR`` afterwards);
  ``chase`` (a random permutation of ``CacheLines + CacheLines / 4`` lines drawn from twice as
  many, recorded, replayed in ``REPLAY_RECORD`` so that the new list replaces the old one, the
  new list replayed in ``REPLAY_RECORD`` with one visit in eight absent, then (not on Gateway,
  for run time: 20,480 visits a pass) a replay of the list that pass wrote; no miss of match
  where the model finds none); ``two_engines`` (two
  engines on two ports with their own windows, lists and chases at once, depths 6 and 10);
  ``chase_pause`` (PAUSE, accesses while paused, RESUME, then PAUSE, save, STOP, RESTORE into
  the same engine, RESUME, to the end); ``reset_active`` (a reset 3,000 to 5,000 cycles into a
  ``REPLAY_RECORD`` chase with another engine recording: the whole status zero, no request,
  then a record and a replay). A visit of the chase waits for the one before: 100 cycles after
  a ``DEMAND_MISS``, 10 after a ``PF_HIT``, until the prefetch's answer plus 10 after an
  ``INFLIGHT_HIT``; during the replays of ``chase`` and ``two_engines`` every request is
  answered after 80 to 120 cycles, as a miss to memory. Each replay prints ``PERF lpf_unit_coverage``: the fraction of its visits
  whose line had a list prefetch issued before the visit (``PF_HIT`` or ``INFLIGHT_HIT``) and
  the fraction that found the line resident (``PF_HIT``), with no target of its own (the
  targets are the top-level ones). The chases of ``two_engines`` and ``chase_pause`` are of
  ``min(ChaseLines / 2, 2048)`` lines.
  Events: the bench sends them in the order its stimulus makes them, at most one per bank per
  cycle and, within a cycle, to each engine in rising bank index (the engine's order), so that
  the model takes them in the engine's order; a cycle with several events of one engine occurs
  only where the stimulus makes them (Gateway and the smoke point). Not covered by this bench:
  commands given while events of the engine are still before E2 (the bench waits), intake drops
  and E2 stalls (``evt_drop`` fails the run), a change of ``spm_base`` or of the binding during
  a pass, START in ``ERROR`` with requests in flight, the AxPROT of a prefetch (not stated by the
  specification), the cycle-exact latency of E2 and of issue (bounds only).
  Runs of this bench (``make BUILD=... build/.../test/unit/tb_axl_lpf_<cfg>.<seed>.res``,
  Verilator 5.052, on a loaded shared machine), against the unit RTL at commit "List
  prefetcher: events taken in strobe order through an ordered intake queue; known
  limitations": ``tb_axl_lpf_ctl`` seeds 1 and 2 pass (Controller: the chase's visits all had
  a prefetch issued ahead, 21% to 32% found the line resident, since the single bank's three
  prefetch credits at 80 to 120 cycles per answer limit the rate); ``tb_axl_lpf_smoke`` seed 1
  passes (100% with a prefetch issued ahead, 60% to 65% resident); ``tb_axl_lpf_gw`` seed 1
  passes in 145 s (130,664 checks; chase of 20,480 visits: 100% with a prefetch issued ahead,
  65.2% resident; the new list with one in eight absent, 17,920 visits: 100% and 59.7%; two
  engines at depths 6 and 10: 68.8% and 77.7% resident). The form of the bench with a fourth
  chase pass on Gateway passed seed 1 in 784 s under heavier load. On earlier RTL of the unit the bench stopped at two of its assertions, both
  on legal programming: ``a_line_bound`` of the record buffer when a buffer length was written
  below the last record line in ``IDLE``, and ``a_push_stable`` of the read-ahead at a START or
  RESTORE after the STOP of a replay; neither fires on the RTL above.

Runs (``make BUILD=... build/.../test/unit/<tb>.<seed>.res``, Verilator 5.052,
on a loaded shared machine): ``tb_axl_pf_gw``, ``_ctl``, ``_smoke`` seeds 1 and 2 pass. The bank
benches on the bank with the fill beat interface and early restart: ``tb_axl_bank_gw``,
``_ctl``, ``_smoke`` seeds 1 and 2 pass (Gateway also seeds 3 to 6, its binary run by hand
outside the list);
every early restart case answers 6 cycles after the beat of the last needed word, before the
last beat where that beat comes later (Gateway and the smoke point 69 cycles before it with the
critical beat's words, Controller 169); with the ``err_queue`` stimulus of
three sources per cycle, ``tb_axl_bank_ecc_gw`` seeds 1 and 2, ``_ctl`` seeds 1 to 3 and
``_smoke`` seeds 1 and 2 pass, every test (``err_queue``: 4 of 24 records lost in 3 cycles with
a drop on Gateway, 3 of 18 on Controller, 4 of 20 on the smoke point; cycles with two and
with three new records, read from the bank's internal source vector and printed only: 4 and 3,
4 and 2, 4 and 3; the same on every seed run). Run on copies with planted faults (Controller,
seed 1): ``ovf`` never set, and the three sources entering the queue in reverse order, each
fail ``err_queue``.
Top-level tests updated with these rules (``exclusives``: a 128-byte exclusive read answers
OKAY and its exclusive write fails; ``selftest``: only the beat overlapping the poisoned word
answers SLVERR; ``atomics``: big-endian Store and Load of every operation and size, with the
model's values): smoke point seeds 1 to 3 pass (``selftest`` seeds 1 and 2); Controller seeds 1
and 2 pass (``selftest`` seed 1); not run on Gateway.

Not yet written
---------------

The scoreboard models atomics and exclusives (``dv/README.rst``, scoreboard rules); the random
generator issues them only when a test asks for them (random_amo). Not written yet:

- ECC: single-bit correction in tag and data, uncorrectable data (SLVERR until invalidated),
  poisoned line written, error log and interrupt, the scrubber (race 5 has race_uncorr, with
  the storage injector);
- registers: APB access rules, PSLVERR cases, the clock-domain crossing, interrupts;
- AxQOS and port weights: random_cfg programs them, but arbitration order is not visible in
  data and no test measures the weighted shares (a latency-distribution test is planned).
  poisoned line written, error log and interrupt, the scrubber, uncorrectable dirty victim
  (race 5);
- registers at the top level (the register block's own test is above): access through the
  top-level APB port, interrupts from live errors and maintenance;
  poisoned line written, error log and interrupt, uncorrectable dirty victim (race 5) in a
  random mix (the directed tests above cover each alone);
- registers: APB access rules, PSLVERR cases, the clock-domain crossing, interrupts;
- hash masks other than the reset values;
- AxQOS and port weights (arbitration order is not visible in data; a latency-distribution test
  is planned).

Deliberate test bugs
--------------------

These are deliberate test bugs: one-line faults applied to a copy of the RTL (never as a switch
in the product) to show that the named test catches each. The project's table of deliberate
test bugs and the script that runs it are described in ``test_bugs.rst``; the five below belong
to the environment bring-up, were each built once on the smoke configuration and run with
smoke and random, seed 1, and are not rows of that table.

.. list-table::
   :header-rows: 1
   :widths: 36 22 30 12

   * - Deliberate test bug
     - Test expected to catch it
     - How it is caught
     - Status
   * - A flipped data bit on the hit path (bit 0 of the corrected line read from the data array,
       ``axl_bank_data``)
     - smoke, random
     - scoreboard data mismatch on the read after a hit
     - caught by both
   * - A dropped write strobe (byte lane 0 of a write ignored when merged into the line at S5,
       ``axl_bank``)
     - smoke, random
     - scoreboard data mismatch when the byte is read back
     - caught by both
   * - A wrong RID (bit 0 of every RID inverted in the top level)
     - smoke, random
     - driver and protocol checker: R for an ID with no read outstanding, RLAST on the wrong
       beat
     - caught by both
   * - A skipped write-back (the push of a dirty victim into the write-back buffer dropped at
       allocation, ``axl_bank_ctl``)
     - smoke, random, races
     - smoke: written bytes missing in the DRAM model after the eviction; random: data mismatch
     - caught by smoke and random
   * - A reordered response within an ID (two R bursts of one ID returned in the wrong order)
     - random
     - protocol checker (in-order responses within an ID); scoreboard data mismatch (the bursts
       have different addresses)
     - not yet run

Two more, for the atomic and exclusive checks of the scoreboard, were each built once on the
smoke configuration (a copy of the design, built under the build folder) and run with seed 1:

.. list-table::
   :header-rows: 1
   :widths: 36 22 30 12

   * - Deliberate test bug
     - Test expected to catch it
     - How it is caught
     - Status
   * - The signed compare of the atomic ALU takes the operand's sign instead of the old
       value's when the signs differ (``axl_amo_alu``, ``lt_s``)
     - atomics, random_amo
     - scoreboard data mismatch on the bytes an SMAX or SMIN left
     - caught by both
   * - Write observations never clear an exclusive reservation (``axl_fe_excl``, ``valid_d``
       without the observation term)
     - exclusives, random_amo
     - scoreboard: exclusive write passed where the model says it must fail; exclusives: its
       own check of the write after an intervening write
     - caught by both

A first attempt at the skipped write-back cleared the victim's ``victim_wb`` flag instead of its
push; it survived smoke and random, since that flag only feeds the observation point and the
error log of an uncorrectable dirty victim, which these tests do not read.

What was run
------------

The environment was built against the RTL top level ``axl_l2c`` of every configuration
(Verilator 5.052 with the options of the Makefile's test builds, ``-j 4``, on a shared 8-core
machine) and the environment tests of this plan were run. Results of the last runs:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Gateway
     - Controller
     - Smoke point
   * - smoke, random, backpressure, reset, rand_init, errors
     - pass, seeds 1 to 8
     - pass, seeds 1 to 12
     - pass, seeds 1 to 12
   * - selftest
     - pass
     - pass
     - pass
   * - perf_hit_latency
     - 9 cycles (target <= 9: met)
     - 9 cycles (no target)
     - 9 cycles (no target)
   * - perf_hit_bw
     - 3.995 beats per cycle (target >= 3.4: met)
     - 1.999 (no target)
     - 2.999 (no target)
   * - perf_miss_bw
     - 0.911 beats per cycle, the smaller of the two manager ports (target >= 0.9: met)
     - 0.264 (no target; four MSHRs for one bank)
     - 0.509 (no target; one manager port for two banks of eight MSHRs)

Two design faults found on the way were fixed in the RTL before these runs: AWREADY and
ARREADY high while a port was still held in reset (an AW accepted at the reset release was
lost; the reset test failed on every configuration), and a second synchronizer on the APB reset
(a reset-synchronizer assertion failed at the first APB clock edge for about one seed in four).

Race 1 was not observed in the runs above; the ``make coverage`` run later saw ``miss_on_victim``
in Gateway backpressure and random and in smoke backpressure. ``merge_in_fill`` was
hit in random and backpressure.

Before the RTL existed, the environment ran against a throwaway behavioural stand-in of
``axl_l2c`` (an AXI memory per port, not part of the project), where the scoreboard caught a
flipped read data bit and a dropped write byte planted in the stand-in.

Runs with atomics and exclusives in the scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the scoreboard took over atomics and exclusives, the checker took the single-beat WRAP of
AtomicCompare, the request rules became a level of the control interface and the storage error
injector was added, the testbench of each configuration was built again (Verilator 5.052,
the options of the Makefile's test builds, ``-j 3`` or ``-j 2``) and run with seed 1 unless
stated:

- smoke point: smoke, random (seeds 1 to 5), backpressure (1 to 3), reset (1, 2), errors (1, 2),
  rand_init, perf_hit_latency, perf_hit_bw, perf_miss_bw, selftest pass; the feature tests
  atomics, exclusives (seeds 1 to 3 each), spm, maint, races (1, 2), perf_atomic (1, 2) and
  perf_prefetch pass; random_amo passes seeds 1 to 6.
- Controller: smoke, random (1, 2), backpressure, reset, rand_init, errors, races,
  perf_hit_bw, perf_miss_bw, perf_hit_latency, selftest, atomics, exclusives, spm, maint,
  perf_atomic, perf_prefetch and random_amo (seeds 1 to 3) pass.
- Gateway: smoke, random (1 to 3), backpressure (1, 2), reset, rand_init, errors,
  perf_hit_latency (9 cycles, met), perf_hit_bw (3.995, met), perf_miss_bw (0.911, met),
  selftest, races, atomics, exclusives, spm, perf_atomic (2 cycles per atomic, met),
  perf_prefetch (the test passes; its figure, 0%, misses the target) and random_amo (seeds 1
  to 3) pass;
  maint fails (a range clean-and-invalidate leaves one dirty line of its range cached and not
  written back; seed 2 passes).

Not run: the seeds of the lists beyond those above, and coverage builds.

Runs of the full suite
~~~~~~~~~~~~~~~~~~~~~~

``make test`` of the integrated design (every list of the five configurations, every unit test;
``make BUILD=... COVERAGE=0 test``, Verilator 5.052, on a shared 8-core machine): 197 runs
passed and none failed; ``dv/tests/known_failures.list`` lists no test. The bank unit benches
and a subset of the top-level lists were run again after the last change of the bank's tag
array (landed-word forwarding): every run passed. The performance figures of that run are in
``known_issues.rst`` ("Performance targets"). Race counts over the lists are in the race table
above.

Runs of the stronger checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the scoreboard's beat accounting, the self-test's corruption of every beat, lane and
code, ``inj_random``'s bounded SLVERR, the performance verdict and the scoped assertion control
of ``wlast_chk`` (Controller, Verilator 5.052, coverage build, shared machine):

- the full Controller list (``make BUILD=... JOBS=3`` on the 53 result files of
  ``dv/tests/tests_controller.list``), on a copy of the tree taken before the last fix of the
  self-test: 52 runs passed; ``selftest`` failed, on ten of its new cases only (a read and a
  write of the scratchpad window at the Gateway address, which is no DECERR address on
  Controller). With that fixed (the window taken from the model's ``SPM_BASE``), ``selftest``,
  ``smoke`` and ``inj_random`` passed again on a build of the final tree (``selftest``:
  corruption cases all flagged; ``inj_random``: 9 double-bit injections of 32, 8 SLVERR
  answers explained by 3 words). No run fails because of a stronger check, so
  ``known_failures.list`` gains no entry.
- ``wlast_chk`` without ``$assertoff`` (the run of the list above): no assertion fired, the
  test passed. Not run on the smoke point or Gateway.

Not run: the smoke point and Gateway lists, the unit tests, and any Gateway performance test
with the verdict (the release table's rule has acted on no Gateway run yet).

CI time
-------

Targets: ``.ci/run`` from a clean clone with an empty HOME in at most 30 minutes on 8 cores and
at most 100 minutes on 2 cores, with no check dropped, no row of the mutant or test-bug tables
removed and no test shortened below what its check needs. The specification aims CI at half an
hour once every unit runs at the top level and names no machine; the project takes the half hour
on 8 cores, the build machine of these runs, and adds the 2-core target, so that a clean clone
also runs its CI on a small build machine or CI runner within a bounded time.

Measured on this release: a clean clone of main (its RTL that of commit ``682942b``) with an empty
HOME on the 8-core machine with nothing else running, started 07:09 UTC on 2026-12-20 (``git clone
<repo> /tmp/ci-run2 && cd /tmp/ci-run2 && HOME=$(mktemp -d) /usr/bin/time -v bash .ci/run``), the
compiler cache empty: **2,378 s (39.6 minutes) on 8 cores, all seven steps passed, 17,829 CPU s**
(user 16,630 s and system 1,199 s by ``time``; 749% of a core on average; largest process 3.7 GB).
The 30-minute target is missed. The 2-core time was not measured; the CPU seconds bound it from
below at 8,915 s (149 minutes) on 2 cores, so the 100-minute target is missed too. The steps (wall
time, CPU s, side by side):

.. list-table::
   :header-rows: 1

   * - Step
     - Wall s
     - CPU s
   * - ``test`` (239 runs passed, 0 failed; five testbench builds and every unit bench)
     - 2,358
     - 8,465
   * - ``test-bugs`` (18 rows, 18 caught)
     - 2,068
     - 4,703
   * - ``mutants`` (30 rows: 27 killed, 1 proved equivalent, 2 waived)
     - 1,943
     - 4,122
   * - ``elab``
     - 258
     - 237
   * - ``lint``
     - 190
     - 147
   * - ``formal`` (37 of 37)
     - 71
     - 132
   * - ``coverage`` (after ``test``)
     - 20
     - 19

The testbench builds of a first run of the same tree (started 06:26 UTC, two formatting
slips and three table rows failing, 2,390 s and 16,832 CPU s in all) took, wall time beside the
other steps: Gateway 1,072 s (Verilator 210 s, C++ 862 s), smoke point 769 s, Controller 640 s,
``bank1m`` 573 s, ``spm2k`` 555 s. The previous release's clean-clone run, its steps one after
another, took 6,052 s. What remains is CPU: the make test step alone is 8,465 CPU s, over 17
minutes of all 8 cores, and the mutant and test-bug rows together 8,825 CPU s (each row builds
a copy at ``-O0`` and runs its test; a failing row runs its test to its end).

How ``.ci/run`` runs the steps (``Makefile``, "ci"; ``.ci/step``): one ``make ci`` with ``nproc``
jobs, whose goals are the seven steps, each a make of its own that takes its jobs from the outer
make's job server (a make started under a job server no longer forces its own ``--jobs``, so the
compiles of every step, Verilator's sub-makes and the mutant and test-bug copies' builds all share
the ``nproc`` jobs). ``lint``, ``elab``, ``formal``, ``mutants`` and ``test-bugs`` need nothing of
``make test`` and start with it; ``coverage`` starts when ``make test`` has passed. (``elab``
started after ``make test`` until its Yosys elaboration of Gateway went from past 14.8 GB of memory
to 1.1 GB, below.) ``test`` is the first goal, since the Gateway testbench build is the longest
chain. Every step runs to its end; its output goes to ``build/ci/<step>.log`` and is printed when it
ends, followed by one line with its wall time, its CPU seconds (user and system of everything it
ran, from the shell's ``times``) and the load average at its start and end. At the end ``.ci/run``
prints a table of every step's verdict, wall time and CPU seconds, the total time and the total CPU
seconds, and fails when any step failed or did not run. A 2-core time is estimated from the CPU
seconds only where it was not measured. Not measured: the job server does not count the rows that
``mutants.sh`` and ``test_bugs.sh`` run side by side (``MUTANT_JOBS`` and ``TEST_BUG_JOBS``, half of
``nproc``): each row's make runs one job without a token, so up to ``nproc - 2`` jobs more than
``nproc`` can run at once.

How the steps share their work:

- ``make test`` builds one testbench per configuration (five) and every unit bench, with
  coverage, and runs every list; ``make coverage`` merges the data of those runs and reruns
  only a run older than its binary.
- A Verilator build has two steps (``Makefile``, ``vl_build``): Verilator (``VL_GEN_JOBS``
  threads, default 2) writes the C++, and Verilator's makefile compiles it as a sub-make of the
  Makefile, so that the compiles of every build and the test runs share the jobs of ``make
  -j``; each build prints its time (Verilator and C++ apart). Verilator concatenates its small
  files into ``VL_OUTPUT_GROUPS`` (16) compiles; its large files (the design's splits) stay
  compiles of their own (below).
- ``make mutants`` and ``make test-bugs`` build a copy per row, in the row's configuration,
  with no coverage, C++ at ``-O0`` and through one compiler cache, rows side by side (half of
  ``JOBS`` each, ``MUTANT_JOBS`` and ``TEST_BUG_JOBS``), each row running its named test only.
  The two tables share one baseline copy (``dv/scripts/row_base.sh``, ``build/row_base``): each
  configuration that a row of either table names is built there once and each configuration,
  test and seed run once, under locks, so that the two steps side by side do not build or run
  the same baseline twice; the baseline's build fills the compiler cache for the rows.
- ``make elab`` elaborates the units and the three configurations as independent targets of one
  ``make -j``, so they run side by side. The top level's Yosys run reads the design as the layout
  flow does (``AXL_ASAP7``, ``rtl/common/asap7/asap7.f`` first, as ``make macros``; ``Makefile``,
  "elab"): a RAM over the wrappers' flop limit (4,096 bits) is a tiling of the platform's macros,
  black boxes to Yosys, a smaller one the wrapper's flop array, and a clock gate the flow's cell
  ``OPENROAD_CLKGATE``, a black box. Read with every RAM as a flop array (as before), the Yosys
  run of Gateway alone (``make BUILD=build/ci/e JOBS=1 build/ci/e/elab/gateway/ok``, load average
  28 to 33) had used 441 CPU s in 1,086 s of wall time and reached 14.8 GB of memory in its
  ``opt_clean`` pass when the kernel killed it. The flop arrays of the RAMs over the limit are
  left to the RAM wrappers' own elaboration (``elab-units``, at their default shape) and to the
  slang checks of the top level, which still read the design without ``AXL_ASAP7``; a
  combinational loop planted in a copy of ``axl_ram_1p_asap7`` (its read data fed back into
  itself) failed the Controller run's ``check -assert`` (two logic loops). Measured with
  ``/usr/bin/time -v`` (CPU s user and system of Yosys and slang; peak memory of the largest
  process), on the shared machine at load average 22 to 27:

  .. list-table::
     :header-rows: 1

     * - Configuration (``make BUILD=build/ci2 JOBS=1 build/ci2/elab/<cfg>/ok``)
       - Flop arrays (its former Yosys command): CPU s, wall, peak memory
       - Macros: CPU s, wall, peak memory
     * - Gateway
       - killed at 14.8 GB after 441 CPU s (above)
       - 58 CPU s, 119 s, 1.09 GB; passed
     * - Smoke point
       - 54 CPU s, 131 s, 1.59 GB (Yosys only)
       - 28 CPU s, 52 s, 0.57 GB; passed
     * - Controller
       - 25 CPU s, 62 s, 0.58 GB (Yosys only)
       - 16 CPU s, 39 s, 0.34 GB; passed

  The three side by side (``make BUILD=build/ci2 JOBS=3 elab-top``, load average 24 to 25) took
  238 s of wall time and 94 CPU s, the largest process 1.08 GB. The Controller run counted 425
  macro and clock-gate cells (``select -count t:fakeram* t:fakeregfile* t:OPENROAD_CLKGATE``). So
  ``elab`` now fits beside the testbench builds, and ``make ci`` starts it with the other steps.
  Then ``make BUILD=build/ci2 JOBS=3 elab`` (the top-level stamps up to date, so the unit runs
  only) passed in 131 s of wall time and 150 CPU s; its largest process, the Yosys run of the
  unit ``axl_bank`` (Gateway's bank, RAMs as flop arrays), peaked at 3.5 GB in 136 CPU s.

Measured, the C++ of the testbench builds (``make test``'s options, coverage on; bytes of the
model code that Verilator compiles at ``OPT_FAST``, default ``-Os``, and of the one-time code,
``OPT_SLOW``, no optimization): Gateway 113 MB and 116 MB, smoke point 45 MB and 48 MB,
Controller 23 MB and 22 MB. Verilator itself took 144 CPU seconds on Gateway, 51 on the smoke
point and 25 on Controller. One Gateway model file of 3.0 MB (``Vaxl_tb_top___024root__3.cpp``)
took 130 CPU seconds at ``-Os``, 52 at ``-O1`` and 12 at ``-O0`` (gcc 12, one process each, on
the shared machine); the largest Gateway model file is 4.8 MB, the largest one-time file 9.8 MB.
So the testbench builds at ``-Os`` were most of the CPU time of ``.ci/run``, and the model's
optimization level its largest single lever; ``VL_TB_OPT`` sets it, and its default is now
``OPT_FAST=-O1``. On the Controller testbench (coverage on, built side by side with an ``-Os``
build on the same machine) the C++ step took 305 s at ``-O1`` against 936 s at ``-Os``, and the
runs of ``random``, ``perf_miss_bw``, ``smoke`` and ``perf_prefetch`` (seed 1) were no slower
(10, 5, 1 and 2 s against 11, 6, 0 and 2 s).

In the integrated ``make test`` of this release at ``-Os`` (``make BUILD=... JOBS=8 test``, one
test-bug run beside it) the testbench builds took, wall time: Gateway 2,604 s, smoke point
2,273 s, ``bank1m`` 2,216 s, ``spm2k`` 1,941 s, Controller 1,874 s, nearly all of it C++; the
longest runs were 180 s (Gateway), 95 s (Controller), 88 s (``bank1m``) and 79 s (smoke point),
and the runs' own times added up to 4,778 s.

Compile units and the precompiled header. Every compile of a testbench's C++ loads the
build's precompiled header (``Vaxl_tb_top__pch.h``: 145 MB on Controller, each of its two
variants about 10 CPU s to make). Measured on the Controller testbench's C++ (make test's
options: ``-O1`` for the model, none for the one-time code, coverage on; the compiler cache
off; gcc 12, on the shared machine at load average 20 to 30):

- 20 small one-time files (about 1 KB each) took 36 CPU s compiled one by one and 2.2 s
  compiled as one file; 20 small model files (100 KB in all) took 44 and 6 CPU s.
- With one compile per file (``--output-groups 0``, 405 compiles) the C++ took about 1,130
  CPU s (115 files measured, among them every large one, and the rest estimated from every
  fourth file: model files 3.0 CPU s, one-time files 2.1 CPU s each); with 16 groups (50
  compiles) it took 375 CPU s, plus 21 for the two headers and 35 for Verilator's run-time
  library (the last shared between builds through the compiler cache). The largest compiles
  with 16 groups were the design's splits, 18 CPU s at most, and the class groups, 14 at most.
  Verilator itself took 26 CPU s.
- The smoke point's testbench with 16 groups (``make BUILD=build/ci/sm JOBS=3
  build/ci/sm/test/smoke/obj/Vaxl_tb_top``, the same options, cache off, load average 28 to
  33): 915 s of wall time (Verilator 79 s, C++ 836 s), 625 CPU s in all, 585 of them in 59
  compiles. Verilator put several of the design's splits into each group here: the largest
  compile was a group of four files (4.7 MB, 55 CPU s).
- Not measured with groups: the Gateway, ``spm2k`` and ``bank1m`` testbenches and the unit benches;
  with one compile per file, the smoke point's build was not measured either. The generated C++ of
  the design's splits (groups 0, main at ``036b452``) is 155 MB in 104 files on Gateway, 73 MB in 53
  on the smoke point, 52 MB in 39 on ``bank1m``, 39 MB in 33 on ``spm2k`` and 38 MB in 30 on
  Controller; the classes are the same on every configuration.

Mutant and test-bug copies and the compiler cache. A row's copy differs from the baseline in
one line, and Verilator's output for it differs in little: for mutant ``m01`` (Controller, one
line of ``axl_amo``) one of the 405 generated files with ``--output-groups 0`` (a split of the
design, ``Vaxl_tb_top___024root__2.cpp``) and the generated makefile (the copy's absolute
path, which the compiler cache rewrites relative to the copy, ``CCACHE_BASEDIR``). Measured
with 16 groups, Controller, C++ at ``-O0``, an empty cache of its own (``make BUILD=build/ci``
is not the CI's folder; ``dv/scripts/mutants.sh`` with one row, then
``dv/scripts/test_bugs.sh`` with one row on the same baseline):

- The baseline's build: 59 compiles, 261 CPU s, Verilator 23 s of wall time.
- Row ``m01``: 31 of its 59 compiles missed the cache (147 CPU s): every compile of the model's
  code (``OPT_FAST``). The cause: with ``OPT_FAST=-O0 OPT_SLOW=-O0`` the model's and the
  one-time code's precompiled headers were the same command to the cache (the output name is
  not part of its key), so the cache kept one header for both, the copy got that one for both,
  and the files compiled against the other header missed. Since then the copies and the unit
  benches leave ``OPT_SLOW`` empty (gcc's default, ``-O0``, the same code).
- Row ``driver_byte_write`` (test bugs, Controller, a line of ``sw/``), after ``m01`` had filled
  the cache for that header: 116 of 118 cache lookups hit; its build took 30 s (Verilator 22
  s, C++ 8 s), and its run 131 CPU s: the bug's first scoreboard mismatch came at 9 us of
  simulated time, and the test ran on to its end at 421 us (a failing row's test runs to its
  end; the baseline's run of the same test took 6 CPU s).
- The test-bug step reused the mutant step's baseline build when the sources had not changed,
  and copied and rebuilt it (all cache hits, 14 s of C++) when they had (the Makefile changed
  between the two runs).

- With ``OPT_SLOW`` left empty, again from an empty cache: the baseline's build took 295 s
  (Verilator 26 s, C++ 269 s, 231 CPU s of compiles), and mutant ``m03`` (``axl_regs_pmu``)
  missed the cache in one of its 59 compiles (the split holding the line, 10 CPU s): its
  build took 46 s (Verilator 27 s, C++ 19 s). A row costs its Verilator run, one or a few
  compiles, the link and its test.

Test-only configurations. ``spm2k`` (three runs) holds ``spm_cross``, whose 2 KiB scratchpad
slot needs eight ways at 16 KiB, a point of the whole top level (slot decode of the front end,
ways of the banks); ``bank1m`` (four runs) is the only point whose replacement state (15 bits
per set, 1,024 sets) is split into several arrays, a branch of ``axl_repl`` that ``smoke``,
``random``, ``repl`` and ``maint`` exercise there through the whole cache. A unit bench of
``axl_repl`` at 1,024 sets and 16 ways would reach the split branch at a fraction of a
testbench build, but would check the replacement unit alone, not the whole cache's data
through it; none exists, so both builds stay (each one testbench build of ``make test``).

Longest runs of ``make test``, from the integrated ``make test`` of this release at ``-Os``
(above; RTL before its last fixes, on the shared machine): its 230 runs used 3,245 CPU s, of
which the unit benches 963 (``tb_axl_regs`` 486 in three runs), Gateway 1,459, the smoke point
421, Controller 290, ``bank1m`` 105 and ``spm2k`` 8. Cycles are the simulated time at 2 ns a
cycle (Verilator rounds it to the microsecond); the unit benches have their own clocks.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16

   * - Run
     - Cycles
     - Wall s
     - CPU s
   * - ``unit/tb_axl_regs`` seeds 1, 2, 3
     - (unit bench, 2 ms)
     - 243, 242, 238
     - 161, 166, 160
   * - ``gateway/perf_maint.1``
     - 108,000
     - 180
     - 136
   * - ``gateway/maint.1``
     - 117,000
     - 158
     - 99
   * - ``gateway/races.1``
     - 101,000
     - 138
     - 94
   * - ``gateway/scrub.1``
     - 100,500
     - 149
     - 93
   * - ``gateway/maint_range.1``
     - 72,500
     - 131
     - 86
   * - ``gateway/race_spm.1``
     - 64,500
     - 114
     - 74
   * - ``gateway/perf_miss_bw_dirty.1``
     - 27,000
     - 118
     - 70
   * - ``unit/tb_axl_bank_gw`` seeds 1, 2
     - (unit bench)
     - 101, 118
     - 69, 66
   * - ``gateway/reg_map.1``
     - 73,500
     - 98
     - 65
   * - ``controller/pf_table.1``
     - 301,500
     - 95
     - 64
   * - ``bank1m/maint.1``
     - 115,500
     - 88
     - 61
   * - ``gateway/sw_driver.1``
     - 68,500
     - 77
     - 57
   * - ``smoke/races.1``
     - 107,000
     - 79
     - 54

No test was shortened: what each of these checks needs of its length (``perf_maint`` measures
a whole-cache clean with every line dirty; the others were not analysed) was not measured
against its length, and a Gateway testbench build to check a shorter run did not fit beside
the other builds on the machine. The tests that the mutant and test-bug rows name took under
10 CPU s each in that run (at ``-Os``), except ``smoke/races`` (54); a failing row's run goes
on to the test's end (above).

Runs of ``.ci/run`` and of its parts:

- ``make ci`` itself, with two of its steps (``make BUILD=build/ci/t JOBS=3 CI_STEPS="formal
  lint" ci``, load average 20 to 22 from the other work on the machine): both started
  together; ``formal`` passed in 122 s (103 CPU s), ``lint`` in 183 s (160 CPU s), and the two
  step lines and logs printed as each ended. The other steps were not run through ``make ci``.
- The shared baseline with both tables side by side (``dv/scripts/mutants.sh`` with ``m05`` and
  ``dv/scripts/test_bugs.sh`` with ``driver_byte_write``, started together on one
  ``BASE_DIR``): one script copied the baseline again (its sources had changed) and rebuilt it,
  the other waited on the lock and found the build up to date.
- A clean-clone ``.ci/run`` of main before these changes (``036b452``, the steps one after
  another, niced) was started at 04:19 UTC beside the other work on the machine (load average
  20 to 33): ``make lint`` passed in 54 s (132 CPU s); at 05:10 UTC ``make test`` had built
  the unit benches (the longest, ``tb_axl_bank_ecc_gw``, in 1,328 s: Verilator 162 s, C++
  1,166 s) and compiled 50 of the Gateway testbench's 565 files. It is not a figure of this
  release.
- In that run, at one compile per file and under that load, the unit benches' builds took
  (wall time, Verilator and C++): ``tb_axl_regs`` 3,294 s (1,832 s and 1,462 s),
  ``tb_axl_bank_ecc_gw`` 1,328 s (162 and 1,166), ``tb_axl_bank_ecc_ctl`` 954 s,
  ``tb_axl_bank_ecc_smoke`` 849 s, ``tb_axl_bank_smoke`` 633 s, ``tb_axl_bank_gw`` 622 s,
  ``tb_axl_bank_ctl`` 496 s and ``tb_axl_pf_gw`` 290 s; their CPU seconds were not recorded.
  Verilator's 1,832 s on the register bench (three instances of ``axl_regs``) is longer than
  its run on the whole Gateway testbench (144 CPU s, above): run alone with ``--stats`` it took
  220 CPU s, 213 of them in its ``V3Gate`` pass (``known_issues.rst``).
- The register bench with ``-fno-gate`` (``VL_UNIT_EXTRA_tb_axl_regs``; its Verilator command
  with ``--stats`` run under ``/usr/bin/time -v``, load average 22 to 27): without the option
  Verilator took 232 CPU s and 803 s of wall time, 739 s of it in ``V3Gate``; with it 21 CPU s
  and 58 s, writing the same C++ (38.5 MB against 38.8 MB in 26 files, the three largest 10.6
  to 11.4 MB). ``make BUILD=build/ci2 JOBS=3 build/ci2/test/unit/tb_axl_regs.{1,2,3}.res``
  (coverage on, ``-O0``, load average 15 to 25): the build took 538 s of wall time (Verilator
  65 s, C++ 473 s); seeds 1 to 3 passed, 141 to 145 CPU s each, against 160 CPU s each without
  the option in the integrated ``make test`` (another load). That make used 783 CPU s in all, 431
  of them the three runs, so about 350 for the build.
- The bank benches, two on each configuration: Verilator alone (make test's options, coverage
  on) wrote 15.3 MB of C++ in 35 files for ``tb_axl_bank_ctl`` and 20.1 MB in 37 for
  ``tb_axl_bank_ecc_ctl``; a trial top holding both bodies (a copy of ``dv/unit/bank`` under
  ``build/ci2`` with the two include guards of the DUT and memory files taken out) wrote 30.4
  MB in 54 files, both ``axl_bank`` instances flattened into the root class. One build per
  configuration would so save about a seventh of the C++, not half, and was not made
  (``known_issues.rst``).
- The clean-clone ``.ci/run`` of this release is the one under "CI time" above: 2,378 s on 8
  cores; the 2-core time was not measured. Neither target is met.

Estimate, of this release's CPU seconds, from the figures above (measured as a whole: 17,829 CPU s
under "CI time"): the five testbench builds about 3,200 (measured: Controller 460 with Verilator,
the smoke point 625; the others scaled by the size of their design splits, at 4.8 CPU s a MB of
split at ``-O1`` as on Controller, plus the same classes, which gave 600 for the smoke point), the
runs of ``make test`` about 3,250 (at ``-Os``), the unit benches' builds not estimated, the mutant
and test-bug baselines and their 42 rows about 4,000 to 6,000 (a row's Verilator run of 25 to 150
CPU s by configuration, a few compiles, its test, a failing test running to its end), lint, formal
and elab about 1,000 (Gateway's elaboration alone over 441 then; 58 since it reads the RAMs as
macros, above). That is 11,500 to 13,500 CPU s plus the unit benches' builds: on 2 cores over the
100-minute target by this estimate, and on 8 cores near the 30-minute one only with the cores kept
busy throughout.
