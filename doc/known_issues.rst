Known issues
============

One list of what is not built, what misses its target, which tests fail and which weaknesses
are known, a line and a reason each. A figure names the make target and test that measured
it; the figures are those of the full ``make test`` of the integrated design (Verilator 5.052,
seed 1 unless stated). The targets are the specification's, or, where it states none, the
project's sign-off targets (``synthesis.rst``, "Sign-off targets"; ``test_plan.rst``, "Performance
tests" and "CI time"), each with its reason there.

.. contents::
   :local:

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State and reason
   * - Line storage in SRAM macros
     - Built in part. On the platform's macros on ASAP7: tag and data arrays, the reorder
       buffer's lines, the bank's write data store (``bank.rst``, "Write data store"), the bank's
       response queue and each front end's AR queue (``axl_fifo_ram``), the write-back data
       (every configuration), the MSHR line buffer (two RAMs with byte write enables, one for
       the merged writes and one for the refill beats, every configuration), the replacement
       state (Gateway; Controller's 64 x 3 bits stay in flops), the manager's write-back line
       buffer. Still flops: the write merge buffer (gated per entry and word), the reorder
       buffer's slot attributes and the crossbar's queues (gated). Several macros are mostly empty (the
       write-back data and the response queue use 8 and 4 of a ``fakeregfile_32x46``'s 32
       words; the MSHR line buffer 16 of 32 on Gateway, 4 on Controller, each RAM 12 macros).
   * - Response path narrower than a line
     - Specified, not built: ``architecture.rst`` ("Record widths and where they are stored")
       gives 256-bit response beats, two per line, critical half first, and the beat
       interface; the bank, the crossbar and the reorder buffer still move a whole line per
       response transfer (``axl_rsp_t`` with a 512-bit ``rdata``), so the bank's response
       queue head registers, the crossbar's response registers and the reorder buffer's
       first-beat, late-bypass and in-flight registers stay line-wide or select from a line.
   * - Write data beat-wide, request record with the command only
     - Specified, not built: the write data still travel with the request as one line
       (``wdata``, ``wstrb``, ``amo_cmp`` of ``axl_req_t``), so the write assembler keeps its
       line buffer and three payload entries and the crossbar its data slots (more than one
       bank) and line-wide request registers. The command part is one record
       (``axl_req_cmd_t``); ``axl_req_t`` lists its fields once more beside the data part
       (``req_join`` and the elaboration checks in ``axl_xbar_voq`` and ``axl_bank`` tie the
       two).
   * - Reorder buffer and write assembler split below 600 lines
     - Done: the reorder buffer is its slot control ``axl_fe_rob``, bypass ``axl_fe_rob_byp``
       and R generation ``axl_fe_rob_rgen``; the write assembler is ``axl_fe_aw_dec`` (AW queue
       and decode), ``axl_fe_wr_asm`` and ``axl_fe_wr_req_queue``; each under 600 lines. Not
       done with the split: the reorder buffer's slot attributes are still flops (not in RAM
       behind the wrappers): besides the searched fields (the ID for the predecessor search,
       the data-less flag for the candidates' waiting set) they are read at up to four slot
       indices in one cycle (the pick into the select register, the candidate load, the
       response's slot for the late-bypass capture and the atomic acknowledgement, and the
       late bypass's slot), so a one-read RAM needs those reads moved apart first; and R is still driven through the R FIFO's fall-through, not from
       a register (the bypass's first beat passes from the crossbar's response register to
       ``r_data_o`` through the candidates' beat select; a registered R needs the response one
       cycle earlier, from the bank side of the crossbar, to keep the hit latency of 7).
   * - Bank timing fixes
     - Built: the S4 tag write takes a FILL's line from its S4 record and goes through the tag
       write register (the tag macros' inputs come from flops); the data macros' request, write
       enable and address are decided at S3 and registered inside ``axl_ram_1p`` (``RegCtl``),
       one copy per macro column (15 on Gateway, kept apart by a ``keep`` attribute; the copies
       are in the synthesized netlist); the data injection is decided in the write's cycle from
       registers; the exclusive table applies the S3 commit in the next cycle; the configuration
       is registered at the bank's input. Not built: the data write data registered in the
       wrapper (known only at S4). ``make synth-units SYNTH_UNITS=bank`` on this RTL
       (``bank.rst``, "Timing"): register to register +207.4 ps (S3 tag word through the S3
       decision into the data macros' chip-enable registers; the S3 endpoints from +207.4 ps,
       the wait table's from +220.4 ps), met; the worst path +97.0 ps is from the input
       ``fill_beat_valid_i`` (a port path under the SDC's input delay, not a register path)
       into the replacement state's read register. Hold at the fast corner -2.3 ps (the data macros' chip-enable registers
       straight into ``ce_in``, 30 endpoints) and -1.4 ps (the tag write register into the tag
       macros' ``wd_in``, 624 endpoints) against the macros' 50 ps hold: not met before layout,
       left to the flow's hold repair, which has not run.
   * - ``make pnr``
     - Built (``syn/pnr/``, ``synthesis.rst``, "Results of the layout"); run with the present
       constraints on the RTL of this version: ``maint`` and ``mem_mgr`` passed (routed, 0 DRC
       violations, 0 unrouted nets, no negative slack at either corner), and ``pf`` passed with setup +172.2 ps at ``WC``, under
       the +200 ps goal. ``xbar`` (no hold margin now) passed clock-tree synthesis and global
       routing; its detailed routing was killed by the kernel for memory once and did not finish
       the second time. ``regs`` was stopped in detailed routing (324 violations after its second
       pass) past the 7,200 s ``PNR_TIMEOUT``.
       ``mem_mgr`` ran past the 7,200 s ``PNR_TIMEOUT`` (7,942 s; the time-out was lifted in
       detailed routing) on a machine running up to five layouts. The bank and the port front
       ends are not laid out (below), so ``make pnr`` as the specification asks has not passed.
   * - Layout of the bank and the port front ends
     - Not run: over the 40,000 cells of one layout run on Controller (``make synth
       SYNTH_TOPS=controller`` on the RTL of commit ``fb0e79e``, ``synthesis.rst``, "Results of
       this version, Controller": bank 66,344 cells, port front ends 43,764 and 44,097), waiting
       for the data path rework; not in ``PNR_UNITS``.
   * - Gate-level checks (``make gatesim``)
     - Built (``syn/pnr/pnr.mk``, ``dv/gl/``, ``synthesis.rst``, "Gate level"). On the netlist of
       ``make synth SYNTH_TOPS=controller`` of this version's RTL (commit ``fb0e79e``) the
       Icarus reset check passed (18 control outputs known in each of 2,000 cycles after reset,
       no traffic), and failed as it must on the deliberate bug of ``make gatesim-xreset-bug``
       (``s_axi_bvalid_o[0]`` unknown in all 2,000 cycles). The Verilator run of a testbench
       test on the netlist (``gatesim-test``) was not run on this RTL; on the netlist of commit
       ``036b452`` it has no result (its Verilator step took 86 minutes; its C++ step never
       ran). The check finds only state
       that holds X without traffic: a flop that loads a function of reset state in every
       cycle becomes known within reset and is not caught.
   * - Mutation sign-off (``make mutants``, ``dv/mutants/mutants.tsv``)
     - Run in the clean-clone ``.ci/run`` of ``test_plan.rst``, "CI time" (RTL of commit
       ``682942b``; 1,943 s beside the other steps; 609 s alone in the clean-clone run of
       2026-12-19): 30 rows drawn once (``test_plan.rst``, "Mutants"; seed
       ``143ef777d7e8fc1df713c348ce6c2be6a3ea2a4f``), 15 control and 15 data, every row on the
       line that now holds its logic: 27 killed by their named checker, ``m26`` (ARCACHE into the read request, a field no
       logic reads) proved equivalent by eqy, and two waived with their reasons (``m05``, the
       reset value of ``axl_wbuf``'s ``lk_busy_q``, read only while S3 holds an operation;
       ``m25``, the address of ``axl_regs_apb``'s one read after an APB-domain reset, whose
       response is always dropped). The two waivers are unobservable by argument only: no
       ``eqy`` or ``mcy`` proof was run for them (``m05`` differs from the design in the first
       cycle after reset, ``m25`` after an APB-domain reset: sequential equivalence from reset,
       not the combinational proof of ``m26``). The ``m26`` proof (``dv/formal/mutant_m26.eqy``, run
       by ``make mutants`` through ``dv/scripts/mutant_eqy.sh``) covers the Controller top with
       every unit but the port front ends' read path as a black box, with the bits of each matched
       net joined into one partition (540 partitions in the run of 2026-12-19, all proved; 394 on
       the RTL of the figures that follow). With ``EQY_JOBS=2`` the row took
       186 s in ``dv/scripts/mutants.sh dv/mutants/mutants.tsv OUT m26`` (two builds through a warm
       compiler cache, the ``pmu`` runs and the proof; the proof alone 70 s), against 1125 s with
       16,138 single-bit partitions, whose proof alone took 1079 s on the same machine
       (``dv/scripts/mutant_eqy.sh``, ``EQY_JOBS=2``); with one eqy job the proof took 113 s
       (``dv/scripts/mutant_eqy.sh`` on the mutant's copy), on the loaded 8-core machine. The same
       template run on a copy with ARQOS instead of ARCACHE zeroed (a field that reaches the
       crossbar and the refill), as a control, fails: the read split's queue output of each port is
       not equivalent and the 64 queue entries are undecided at depth 2 (328 of 394 partitions
       proved, eqy exit 2; that control was not run again on this RTL). The rows ``m04``,
       ``m24`` and ``m25``, whose lines moved by synthesis attributes after that run, were run
       again on the final text (``dv/scripts/mutants.sh dv/mutants/mutants.tsv OUT m04 m24 m25``:
       two killed, ``m25`` waived).
   * - Formal proofs
     - ``axl_fifo`` is proved up to depth 4. The credit counters inside
       ``axl_maint`` and ``axl_fe_rob`` and the cells other than the FIFO, spill register and
       arbiters have no proof. ``axl_qos_wrr_arb`` (the crossbar's arbiter) is proved
       (``make formal``, ``formal.rst``) only at reduced sizes: up to four requesters, 2-bit
       weights and 2-bit QoS, a 2-bit class only at two requesters; at the crossbar's size (six
       requesters, 4-bit weights and QoS, 2-bit class) ``abc pdr`` did not finish in 8 minutes,
       so there its starvation and credit bounds are checked in simulation only.
   * - Test mode for scan (``test_mode_i``)
     - Built (``integration.rst``, "Test and DFT"): the top-level input reaches every clock gate's
       test enable (the ICG's ``SE`` pin on ASAP7) and bypasses both reset synchronizers, by
       port through every unit. Weaknesses: the gates' test enable is the static test mode, not
       a scan enable, so in capture the gates stay on and the gate enable logic is observed only
       where it also feeds a flop; the block has no scan-mode constraints (the SDC files set
       ``test_mode_i`` to 0); the SRAM macros have no bypass or self-test. The checks of test
       mode (``unit/tb_axl_test_mode_gate``, ``unit/tb_axl_test_mode_rst``) were written from
       the integration guide's "Test and DFT" section before the RTL had the ports. The ASAP7
       flow with the clock-gate wrapper's direct ``ICGx1_ASAP7_75t_R`` instance and the SDC's
       case analysis of ``test_mode_i`` at 0 ran in ``make synth SYNTH_TOPS=controller`` (RTL of
       commit ``fb0e79e``) and in the ``make pnr`` runs (``synthesis.rst``, "Results of the
       layout"); no run times the test mode itself (``test_mode_i`` at 1).
   * - A named top-level parameter check alone
     - Built: when a top-level check fails, the units are built with a legal stand-in
       configuration (``integration.rst``, "Parameters"). ``dv/scripts/cfg_check.sh
       dv/tests/cases/cfg_checks.list`` (the ``elab/cfg_checks`` step of ``make test``) passed
       39 cases: the legal ones elaborate in slang, and every illegal one shows the named check
       as the first error of slang at its default error limit and of Verilator, and no message
       of a unit file in either; the same script on a copy whose top level passes the illegal
       parameters to the units failed both cases it was given. Remaining: Verilator's ``-Wall``
       reports the top level's own port declarations before the named check when a count is 0
       (``ASCRANGE``, ``NumPorts=0``, ``NumMemPorts=0``) and its port connections after it when
       a width is illegal (``WIDTHEXPAND``); the check accepts messages of the top level's file.
       The Verilator half runs only for the illegal cases (about 10 s each). The prefetcher's
       stream arbiter (``axl_pf_train.sv``, ``first_one``) draws a slang warning
       (``shift-count-overflow``) with ``NumStreams=1``, a legal value no lint or test
       configuration uses; the stand-in therefore takes two streams at least.
   * - Memory of the Gateway elaboration
     - ``make elab`` on the scan test-mode RTL: the 24 units, Controller and the smoke point
       passed; the Gateway top's Yosys run (``read_slang``, ``proc``) was killed by the kernel
       at 13.5 GB resident on the shared 23 GB machine and was not run again. A machine with
       less free memory cannot run the Gateway elaboration.
   * - Integration SDC template
     - ``syn/integration.sdc`` was run in OpenSTA 3.1.0 on the register block's synthesized
       netlist (RTL of commit ``b9ff956``, Controller), kept as one hierarchy level and
       flattened into a top, and on a small design with the register block's crossings
       synthesized with the hierarchy kept (scripts and netlists not committed): every crossing
       endpoint between the two clocks was found and bound to one period of its capturing clock
       at three clock ratios, and a wrong instance, cell or clock name stopped it with an error.
       It has not been run on a whole synthesized top of this version. Its input and output
       delays on the instance's hierarchical pins start or end no path in a flat SoC run
       (``integration.rst``, "Constraints", says what the integrator times instead). OpenSTA
       3.1.0 crashed when ``set_input_delay`` on a hierarchical pin followed a timing update in
       the same session, so the template is sourced before any timing query.
   * - IP-XACT component
     - ``rtl/top/axl_l2c.xml`` is checked for being well formed and up to date with its sources
       (``make lint-regs``); it is not validated against the IEEE 1685-2014 schema (no schema on
       the build machine). ``AWATOP`` and the manager ports' poison signals have no logical
       signal in the AXI4 bus definition and are ports only.

Performance targets
-------------------

Gateway, ``make test``: each performance test prints one ``PERF`` line in its log
(``build/.../test/gateway/<test>.1.log``). A missed target fails its test unless the section
"Performance targets missed" below lists it, and a figure that met its target in the last release
fails outright when it misses now (``dv/tests/perf_release.tsv``). Figures of the clean-clone
``.ci/run`` of ``test_plan.rst``, "CI time" (RTL of commit ``682942b``), seed 1, except the
prefetch row, which gives the RTL of commit ``0859549`` beside it. The RTL changes from
``682942b`` to ``0859549`` (the bank's full-line write and injection changes, the prefetcher's
run-ahead into the next page and its donor floor) were measured again by the prefetch tests only
(``pf.rst``, "Measured results"); no recorded run of the other rows covers them, and no recorded
performance run covers the later registered PMU strobe of the prefetcher (commit ``79c4fad``).
Targets: the specification's, but for the hit bandwidth under miss and the read-miss latency,
which are the project's (``test_plan.rst``, "Performance tests"). The same tests on the RTL before
this release's area work, with the same stimulus (its RAM models given the fill of their own
generator, "Performance figures and stimulus" below), gave hit latency 7, hit bandwidth 3.995,
miss bandwidth 0.936, atomics 2.000, hit bandwidth under miss 0.960 (Controller 0.786, smoke point
0.984), prefetch 92.292%, miss latency 115, miss bandwidth with dirty victims 0.955: no Gateway
figure is lower now; the smoke point's hit bandwidth under miss is (0.980 against 0.984, no target
there).

.. list-table::
   :header-rows: 1
   :widths: 22 15 13 50

   * - Figure (Gateway)
     - Target
     - Measured
     - Test and remark
   * - Hit latency, AR handshake to first R beat
     - at most 9 cycles
     - 7 cycles
     - ``gateway/perf_hit_latency``: 7 cycles to the first R valid, 8 to its handshake (both
       printed in the log). Met.
   * - Hit bandwidth
     - at least 3.4 beats per cycle
     - 3.995
     - ``gateway/perf_hit_bw``. Met.
   * - Miss bandwidth
     - at least 0.9 beats per cycle
     - 0.980
     - ``gateway/perf_miss_bw``. Met. Its figure runs from a manager port's first to its last R
       beat over a fixed 1,200 lines, so it is bounded by how those lines split between the two
       manager ports (at seed 112, 540 and 660: no design could give the lighter port more than
       about 0.82); the steady-state figure is the next row's.
   * - Miss bandwidth, steady state
     - at least 0.9 beats per cycle
     - 0.918 to 0.963 on the five seeds run
     - ``gateway/perf_miss_bw_steady`` seeds 35, 87, 90, 111 and 118: 0.937, 0.963, 0.948,
       0.958, 0.918 (``dv/scripts/run_test.sh`` on a Gateway build of ``make BUILD=<b>
       COVERAGE=0`` of the RTL of commit ``843c07c``; seeds 1 to 120 all met, 0.918 at worst).
       The seeds are those on which the crossbar's earlier queues of two entries per requester and
       bank missed the target (``architecture.rst``, "Miss bandwidth"). Met.
   * - Atomics
     - at most 4 cycles per atomic
     - 2.000
     - ``gateway/perf_atomic``. Met.
   * - Hit bandwidth under miss
     - at least 0.95 (project)
     - 0.992
     - ``gateway/perf_hit_under_miss`` (clean-clone ``.ci/run``, RTL ``682942b``, seed 1). Met
       (Controller 0.812, smoke point 0.997; no target there). The last release measured 0.994
       on Gateway; the front-end and crossbar rework alone kept 0.994, and the merged RTL with the
       bank depths (an atomic behind an atomic of another line waits one cycle at S1, the
       merge buffer and wait table sized per configuration) gives 0.992; the cause of the 0.002
       was not isolated.
   * - Prefetch: demand reads resident at the banks' S3 decision, eight ascending streams at
       one line per 32 cycles
     - at least 90%
     - 92.5%
     - ``gateway/perf_prefetch`` (classified by ``axl_pf_class_mon``): 92.5% (444 of 480) on the
       RTL of commit ``0859549``, run as ``make BUILD=<b> <b>/test/gateway/perf_prefetch.1.res``
       runs it (``pf.rst``, "Measured results"); 92.3% (92.292%, 443 of 480) in the clean-clone
       run of RTL ``682942b``, whose test began every stream at its page's first line (no stream
       crossed a page), before the run-ahead into the next page and the donor floor. Met with 2.5
       points of margin. Controller and smoke point 0% (no target):
       the test's rate is beyond their MSHR-bound rate (weaknesses, "Prefetcher").
   * - Unloaded read-miss latency, AR handshake to first R handshake
     - at most memory latency + 16 = 116 cycles (project)
     - 115 cycles
     - ``gateway/perf_miss_latency`` (100-cycle memory). Met with one cycle of margin: refill
       beats go straight into the MSHR line buffer and the primary read is answered from its
       critical beat (``mem_mgr.rst``, "Early restart"; ``architecture.rst``, "Read-miss
       latency"). Smoke point 115, Controller 119 (no target there).
   * - Miss bandwidth with every victim dirty
     - at least 0.9 beats per cycle
     - 0.958
     - ``gateway/perf_miss_bw_dirty`` (100-cycle memory; the write-backs share the manager ports
       with the refills). A write-back's data entry frees at the
       hand-over to the manager and a record of 16 per bank follows it to its acknowledgement
       (``mem_mgr.rst``, "Throughput"). Smoke point 0.530, Controller 0.272 (no target there).
       With the crossbar's shared header buffers (clean-clone ``.ci/run`` of commit ``817d8dd``)
       seed 1 gives 0.915: met, lower than before; seeds 2 and 3 (``dv/scripts/run_test.sh``)
       give 0.940 and 0.976 against 0.930 and 0.968 with the two-entry queues, so the figure
       moved with the stimulus's timing rather than falling (not analysed further).

Performance targets missed
--------------------------

Gateway performance figures below their target that are known. A performance test fails on a
missed target unless a row below names it, ``<cfg>/<PERF name>`` in the first column
(``axl_test_base::perf_verdict`` reads this section; a row whose figure meets the target fails the
test too, so that the row is removed). A figure that met its target in the last release
(``dv/tests/perf_release.tsv``: the Gateway figures of the previous version that met their
targets) fails its test whether a row names it or not. No figure is listed here.

Failing tests
-------------

Tests listed in ``dv/tests/known_failures.list`` run in ``make test``; their failure is
reported and not counted, and the summary says when a listed test passes again. A line names a
test on every configuration and seed (``<name>``), on one configuration (``<cfg>/<name>``) or one
run (``<cfg>/<name>.<seed>``).

No test is listed.

``spm_cross`` runs on the test-only configuration ``spm2k`` (16 KiB, one bank of eight ways:
2 KiB scratchpad slots; ``cfg.mk``), which ``make test`` builds and lint and elab do not.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fault
     - State
   * - Two-port RAM unit test
     - ``tb_axl_ram`` checks ``axl_ram_2p`` at widths of whole bytes (8, 64, 72) only, and has no
       instance of ``axl_ram_2p_be``, whose flop form now serves both (byte lanes, a partial last
       lane for other widths, a clock gate per word). Partial lanes and byte enables are exercised
       at the top level only: the replacement state's 3-bit and 15-bit arrays and the MSHR line
       buffer (the smoke point's list, seed 1, on this RTL).
   * - Bank unit benches, error answer of a primary read
     - ``tb_axl_bank_*`` accept an error answer of a read against any completed refill of its
       line handed over after the read's acceptance that the read may be the primary of
       (``test_plan.rst``, "Unit tests"): the bench cannot see which MSHR the read allocated, so
       an answer that matches the beats of another of those refills than its own passes too.
   * - Repeated bench and RTL code added in this release
     - ``duplicates --change --base 036b452`` lists 114 pairs of places that share six or more
       lines with code this release added, among them: the test-mode unit benches
       (``tb_axl_test_mode_gate``, ``tb_axl_test_mode_rst``) repeat the clock and check harness
       of ``tb_axl_clk_gate`` and ``tb_axl_rst_sync`` and each other's; the list prefetcher's
       bench body repeats the stream prefetcher bench's crossbar and bank side; the request
       record's conversion functions in ``axl_pkg`` and the crossbar's auxiliary split and join
       have the same shape; the split reorder buffer's modules repeat header and select code.
       Not factored out in this release.
   * - Directed atomic test and the table of atomic misses
     - With mutant ``m01`` (an entry of the table of atomic misses never cleared by its
       fill) the directed test ``atomics`` still passed on Controller (``make mutants`` on this
       release); ``random_amo`` and ``amo_err`` report it by the bank's assertion
       ``a_amo_pend_mshr``, and the row now names ``random_amo``. Why ``atomics`` does not run
       into the stuck entry (too few atomic misses per bank to fill the two entries) was not
       examined.
   * - List prefetcher: unit bench only
     - ``axl_lpf`` is checked by its unit bench ``tb_axl_lpf_*`` alone (``doc/test_plan.rst``,
       "Unit tests"); the unit is not connected at the top level, so the top-level tests of
       the feature (``perf_list_prefetch`` with the coverage, accuracy and list-traffic
       targets on Gateway, the list in the scratchpad window, two engines on two ports, errors
       and reset through the register block) are not written. The bench's ``PERF
       lpf_unit_coverage`` lines are a unit-level figure (visits whose line had a list
       prefetch issued before the visit, against the bench's own latencies) with no target of
       their own; they say nothing about the Gateway targets.
   * - List prefetcher bench: what it does not check
     - The model takes each event when the bench sends it and the bench gives a command only
       once the engine's events are past E2, so a command racing events still in the intake
       is not exercised; ``evt_drop`` fails the run, so intake drops and E2 stalls (both
       record lines waiting) are not exercised; E2 strobes are checked 3 to 11 cycles after
       their event and prefetches against the match pointer as it stood 5 and 8 cycles
       before, not cycle-exactly; the AxPROT of a prefetch is not stated by the specification
       and not checked; a change of ``SPM_BASE`` or of the binding during a pass, START in
       ``ERROR`` with requests in flight and a reset during a list write's answer with data in
       memory are not exercised. Several events of one engine in one cycle occur only where
       the stimulus happens to make them (Gateway and the smoke point, several banks).
   * - The driver and port-default tests on every configuration
     - ``sw_driver`` and ``port_user`` are in the lists of Gateway, Controller and the smoke
       point. Both passed on all three, seed 1, in the clean-clone ``.ci/run`` of
       ``test_plan.rst``, "CI time" (RTL and tests of commit ``682942b``: every list run, 239
       runs passed, none listed as a known failure), and its ``make test-bugs`` caught the
       deliberate test bug ``driver_byte_write`` on ``controller/sw_driver`` (byte writes,
       PSLVERR). The ``sw_driver`` checks of the error example's handling of error kinds 7, 4
       and 6 (commit ``bfeeafb``) came after that run; no run of them on the three
       configurations is recorded in these documents.
   * - B responses swapped within one ID
     - ``id_order`` catches the dropped same-ID dependency of the write response tracking
       (deliberate test bug ``b_order_same_id``, ``test_bugs.rst``; smoke point, seed 1): the
       scoreboard and the test see the SLVERR of the younger illegal write on the older miss.
       Shown on the smoke point only; a swap between two writes that get the same response is
       not visible to any check (the monitor pairs each B with the oldest AW of its ID).
   * - A stale MSHR match
     - ``mshr_reuse`` catches a lookup that ignores the entry's valid bit
       (``mshr_match_stale``) and one that compares the set index only (``mshr_match_alias``),
       smoke point, seed 1. Both are reported by design assertions (``a_hit_not_in_mshr``; for
       the aliasing fault ``a_wait_bounded``, after the merged miss has waited its bound), not by
       a data mismatch: with those assertions compiled out the aliasing fault would be found by
       the cycle watchdog only. A match that ignores a single tag bit is exercised by the test
       (every tag bit, one line apart) but no deliberate test bug of that form was run.
   * - A write hit clearing a line's poison
     - Before the one poison rule, ``poison_partial`` caught a write hit that cleared the poison
       of the word it wrote in part and one that cleared the line's poison (smoke point, seed 1).
       The rows on the rule's lines, ``poison_wr_hit_clear`` (every write hit clears) and
       ``poison_install_clear`` (any merged write clears at the MSHR install, test
       ``poison_merge``), are run by ``make test-bugs``. Poison is set by register injection only
       (no storage injector run).
   * - A one-line maintenance range treated as empty
     - ``maint_line`` catches it (``maint_one_line_empty``, smoke point, seed 1): after the
       one-line clean the DRAM image does not hold the model's content of the line.
       ``maint_range`` catches the same fault class (``line_hi <= line_lo`` for the empty flag of
       a range in ``axl_maint``, on a copy of the RTL, Controller, seed 1; ``maint`` passes).
   * - Corrected errors by source
     - A corrected single-bit error on a hit, a fill and a write-back is exercised by the random
       register injections of ``inj_random`` (data checked: a corrected error must be
       invisible) and on a scrub step by ``scrub`` (record checked); no directed test checks the
       error record of each of the first three sources on its own.
   * - CI time
     - Targets (``test_plan.rst``, "CI time": the specification's half hour, taken on 8 cores, and
       the project's 100 minutes on 2 cores): at most 30 minutes on 8 cores and 100 minutes on 2
       cores for ``.ci/run`` from a clean clone with an empty HOME. Missed after two attempts;
       best figures: **2,378 s (39.6 minutes) on 8 cores**, all steps passed, 17,829 CPU s (clean
       clone of main, RTL of commit ``682942b``, the machine otherwise idle; ``test_plan.rst``,
       "CI time"), against 6,052 s for the previous release. The 2-core time was not measured: the
       CPU seconds put it at 149 minutes at least, missed. This release runs the steps side by
       side as one ``make ci`` under one job server, compiles each testbench's small files in 16
       groups, shares one baseline between the mutant and test-bug tables, fixes a compiler-cache
       key clash of the copies, reads the RAMs as macros in the whole-top Yosys elaboration and
       builds the register bench with ``-fno-gate``. What remains is CPU: ``make test`` 8,465 CPU
       s (five testbench builds with coverage, the unit benches, 239 runs), the test-bug and
       mutant rows 8,825 CPU s. Next levers, not measured: rows that stop at their first mismatch,
       the longest runs shortened where their checks allow, fewer testbench builds for the
       test-only configurations.
   * - CI, the top level's Yosys elaboration reads the RAMs as macros
     - Read with every RAM as its behavioural flop array, ``make elab``'s Yosys elaboration of
       Gateway reached 14.8 GB and was killed by the kernel after 441 CPU s. It now reads the
       design as the layout flow does (``AXL_ASAP7``: a RAM over 4,096 bits is a tiling of
       macros, black boxes) and peaks at 1.1 GB in 58 CPU s (``test_plan.rst``, "CI time"), and
       ``make ci`` starts ``elab`` beside ``make test``. What the Yosys checks of the top level
       no longer see: the flop array of a RAM over the limit at its top-level shape (the flop
       path of ``axl_ram_1p``, ``axl_ram_2p`` and ``axl_ram_2p_be`` is Yosys-checked in
       ``elab-units`` at the wrappers' default shapes only; the slang checks of the top level
       still read every shape without ``AXL_ASAP7``). That flop path is the one the layout
       never uses over the limit. The largest process of ``make elab`` is now the unit run of
       ``axl_bank`` (Gateway's bank, its RAMs as flop arrays): 3.5 GB and 136 CPU s. The whole
       ``make elab`` in one run was not timed on this release: the three top-level runs side by
       side and the unit runs apart (``test_plan.rst``).
   * - CI, Verilator on the register unit bench
     - The env's tasks of ``dv/unit/regs`` reach the env's own signals, so Verilator inlines
       them at every call (three instances of ``axl_regs``) and writes three C++ files of 11 MB.
       With gate-level wire elimination (``V3Gate``) on, Verilator took 232 CPU s, 739 s of its
       803 s of wall time in that pass (load average 22 to 27); the bench now builds with
       ``-fno-gate`` (``VL_UNIT_EXTRA_tb_axl_regs``, ``Makefile``): 21 CPU s, the same C++
       (38.5 MB against 38.8 MB, 26 files), and seeds 1 to 3 passed at 141 to 145 CPU s a run
       (``test_plan.rst``, "CI time"). Verilator warns that ``-fno-gate`` "may cause ordering
       problems"; none showed in the three seeds. Still open: the C++ of the three large files
       (473 s of wall time for the build's C++ at ``-O0`` under load); a restructure of the
       env's common tasks into a class with a virtual interface, which would stop the inlining,
       was not tried. No test-bug row is on this bench.
   * - CI, bank unit benches built once per bench, not once per configuration
     - The six bank benches (``tb_axl_bank_{gw,ctl,smoke}`` and ``tb_axl_bank_ecc_{gw,ctl,smoke}``)
       are six builds of ``axl_bank``, two on each configuration (Gateway, Controller, the
       smoke point, bank 0 each), 496 to 1,328 s of wall time each in the clean-clone run of
       ``036b452`` (``test_plan.rst``, "CI time"). One binary per configuration, the body
       chosen by a plusarg, would not halve them: in a trial top holding both Controller
       bodies (a copy under ``build/``, Verilator only) Verilator flattened both ``axl_bank``
       instances into its root class and wrote 30.4 MB of C++ in 54 files, against 15.3 MB in
       35 files and 20.1 MB in 37 for ``tb_axl_bank_ctl`` and ``tb_axl_bank_ecc_ctl`` built
       apart (35.4 MB), so about a seventh less code to compile. Not done. The sharing would
       also need the include guards of ``tb_axl_bank_dut.svh`` and ``tb_axl_bank_mem.svh``
       dropped (with both bodies in one compile the second body gets no DUT), each body's
       processes gated by the plusarg, and a plusarg column in ``dv/unit/unit_tests.list``.
       A Verilator configuration file with ``no_inline -module "axl_bank"`` on that trial top
       changed nothing (again 30.4 MB in 54 files, both instances in the root class); why
       Verilator does not keep the module was not found.
   * - CI, rows outside the job server
     - ``dv/scripts/mutants.sh`` and ``dv/scripts/test_bugs.sh`` run ``MUTANT_JOBS`` and
       ``TEST_BUG_JOBS`` rows (half of ``nproc`` each) side by side through ``xargs``; each
       row's make takes its compile jobs from the job server of ``make ci``, but runs one job
       without a token, so that up to ``nproc - 2`` jobs more than ``nproc`` can run at once
       on 8 cores (none more on 2); Verilator's generation step runs ``VL_GEN_JOBS`` (two)
       threads in one job.
   * - CI, a failing row runs to the test's end
     - A mutant or test-bug row is decided by the first report of its checker, but the test
       goes on to its end: the ``driver_byte_write`` row's run took 131 CPU s to 421 us of
       simulated time after its first scoreboard mismatch at 9 us (its baseline run: 6 CPU s).
       The testbench has no switch to stop a run at its first failure.
   * - CI, build options are no dependency
     - A testbench or unit-bench binary is rebuilt when a source changes, not when its options
       change (``VL_TB_OPT``, ``VL_UNIT_OPT``, ``VL_OUTPUT_GROUPS``, ``COVERAGE``): after a
       change of options, the build folder must be removed. A clean clone (``.ci/run``) is not
       affected.
   * - Coverage
     - Figures in ``coverage.rst`` (``make coverage``).
   * - Mutants
     - Table in ``dv/mutants/mutants.tsv`` (``make mutants``).

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Weakness
   * - Driver in the testbench
     - ``sw_driver`` runs the driver's C source compiled for the simulation host (as C++, with
       the bridge's access macros): the code a RV32 or Cortex-M0 compiler emits is checked only
       statically (``make lint``, ``lint/sw_access.sh``: every volatile access of the clang-14
       output is one aligned 32-bit access), never executed. The bridge passes each access's
       width and address to the APB as a simple CPU bridge would (PADDR as issued, PSTRB of its
       bytes); a bridge that aligns PADDR is not modelled.
   * - Signal table and IP-XACT port reader
     - ``lint/signal_table.py`` and ``rtl/top/axl_l2c_ipxact.py`` read the top level's ports from
       its source text (one port per line, as the house style and Verible keep it) and fail on a
       header line they do not understand; they do not elaborate the top level, so the widths
       are compared as written, not as evaluated per configuration.
   * - Layout by unit
     - ``make pnr`` lays out each unit alone through its wrapper. A path between two units is
       bounded by complementary budgets: the launching unit's output delay and the receiving
       unit's input delay add up to the period (50% each; 30% at the ports of the crossbar's
       and the memory-side manager's combinational input-to-output paths and 70% on the other
       side of those nets), so the path meets one cycle when both units meet their own
       constraints (``synthesis.rst``, "Constraints"). No layout of the top level (units
       placed together, with the bank and front ends) exists: the wire between two units and
       the skew between their clock trees are not timed, the bank and the front ends are not
       laid out, and the bank, front end and prefetcher have not been timed with these
       budgets: a combinational path from a unit input to a unit output there fails that
       unit's own timing (its two shares add up to the period or more) until its ports get
       shares as the crossbar's have.
   * - Constraints, margins
     - ``syn/constraints.sdc`` sets no clock uncertainty: no jitter or skew margin before
       clock-tree synthesis, so pre-layout slack is optimistic and the layout's slack holds only
       for an ideal clock source. The shares between units add up to exactly the period, with
       nothing for the wire between them. Every port delay counts from the clock pin of the first
       flop of its clock by name (``-reference_pin``), which may sit behind a clock gate, later
       than most leaves of the tree; across a unit boundary the sender's -35 ps and the
       receiver's 32 ps minimum delays leave 3 ps of hold margin for the skew between the two
       units' trees. The raw reset pins (``rst_ni``, ``presetn_i``) are timed as ordinary
       inputs in the unit and top-level runs (no false path, unlike ``syn/integration.sdc``).
       No check fails when a new path between the two clocks bypasses the crossing cells:
       ``syn/sta.tcl`` lists the crossing endpoints only, and the clock-pair bound would time
       such a path as a handshake payload. The comments of ``syn/constraints.sdc`` still give
       ``DFFHQNx1`` as the flow's flop for the minimum delays (the library's fastest flop, which
       the flow does not map; ``synthesis.rst``, "Constraints", gives the flops it maps).
   * - Gate-level testbench top
     - ``dv/gl/axl_gl_tb_top.sv`` is a copy of ``dv/tb/axl_tb_top.sv`` with the netlist in place
       of the RTL, not generated from it; a change of the RTL testbench top that is not carried
       over shows only when ``make gatesim`` runs (outside CI).
   * - Four-state checks
     - Verilator is two-state: the ``AXL_ASSERT_KNOWN`` assertions and the scoreboard's
       unknown-byte branches never fire in ``make test`` or in ``make gatesim``'s Verilator
       run. The one four-state check is ``make gatesim``'s Icarus reset check, with no traffic,
       on the control outputs only (``synthesis.rst``, "Gate level"); X on data outputs, X
       under traffic and the RTL's own X assertions are not checked anywhere.
   * - Prefetcher, many streams
     - ``gateway/pf_table`` (``PFTABLE`` lines; 64-line streams, 100-cycle memory): with 16
       streams at one line per 32 cycles per stream 0% of demand reads are resident (87.8% miss,
       12.2% in flight on a prefetch MSHR), at 16 cycles 0% (99.9% miss); 8 streams at 16 cycles
       also 0%. Past the MSHR-bound rate the hit rate collapses rather than degrades. 16 streams
       at 64 cycles: 80.8%.
   * - Prefetcher, strided streams
     - ``gateway/pf_table``, 8 streams at 32 cycles: resident 88.8% at stride 1, 74.2% at 2,
       45.4% at 4, 4.8% at 8 and 0% at 9 (100% miss): the hit rate falls with the stride, and
       at a stride of 9 lines, beyond ``pf.rst``'s largest stride of 8, no stream is followed
       (as specified). Why the hit rate falls between strides 1 and 8 is not analysed.
   * - Prefetcher, Controller and smoke point
     - ``controller/pf_table`` (one bank, 4 MSHRs, MSHR-bound rate one line per 80 cycles per
       stream): every row at 32 to 64 cycles is 0% resident; two streams at 80 cycles 0% (50%
       in flight on a prefetch MSHR), at 160 cycles 100%. ``smoke/pf_table`` (bound 40
       cycles): one stream at 32 cycles 96.7%, four or more streams at 16 to 64 cycles 0%;
       four streams at 40 cycles 47.1%, at 80 cycles 99.6%. No target on either.
   * - Register block
     - A reset of ``rst_ni`` alone under an access has no time-out: if the response is lost,
       ``PREADY`` stays low until ``presetn_i`` is asserted (``registers.rst``, "Resets"; the unit
       test's ``t_reset_core`` counts such stalls). A request still held by the request
       crossing when the core side is reset is executed again after the reset; its second
       response is dropped, but a write or a read with a side effect acts twice.
   * - Register block
     - A reset of one domain alone that is shorter than the other domain's synchronizer may go
       unseen by the crossings (``axl_cdc_handshake``: a reset of one side alone can lose or
       repeat a transfer); after ``presetn_i`` the read of ``ID`` can then be lost and ``PREADY``
       stays low until the next ``presetn_i``. Not probed: the unit test holds each reset for
       three cycles of its clock.
   * - Bank, error injection
     - The bank ECC unit benches (test ``inj_drain`` of ``unit/tb_axl_bank_ecc_*``) arm a
       single-bit data injection (``at_setway`` drawn at random) and make a merge-buffer drain
       meet, in its own cycle, a write merge or an atomic's line at S5, an atomic's word at S6, a
       drop of its entry by an INVAL or an eviction at S5, and an INVAL of its way at S4, each
       from an idle bank with directed requests; they check that the drain leaves the injection
       armed, where it fires next, the stored codeword and the next read's record. Not tested:
       these coincidences with a double-bit injection, with ``CLEAN_INVAL`` or an invalidation
       by set and way, under random traffic, or at the top level. The assertion
       ``a_inj_drain_leaves`` covers the write and drop cases but not the invalidation at S4
       (only ``inj_drain`` ``DrInval`` catches a fault there). The cases depend on the bank's
       cycle timing from an idle bank: a pipeline timing change makes them fail (each checks
       that its coincidence happened) until the sequences are tuned again; a case that misses
       its coincidence leaves the injection armed, and later checks of the run add follow-on
       errors. An injection armed at a set and way that is only ever
       invalidated stays armed until reset. S3 reports only the lowest way in error of a set,
       so an injected error in a higher way of a set that already holds an error can be
       rewritten unreported.
   * - Scoreboard
     - An AtomicStore's results carry no source write: when an AtomicLoad P and an AtomicStore
       S overlap on a byte, P returns the value before both and a later read returns S applied
       to that same value, P's update was lost (S cannot precede P, whose old value would then be
       S's result), yet the read is accepted. Atomics that return data are checked strictly
       (two that return one old value fail).
   * - Test task ``evict``
     - ``axl_test_ras_base::evict`` evicts a resident dirty line: for each way that is not
       scratchpad, in turn, it gives the partition that way alone and reads a line of the set
       from a region no test uses otherwise; it fails the test unless each read's refill
       appears on a manager port (up to four lines per way) and the line's write-back appears on
       a manager port afterwards. It cannot evict a clean line (no trace on the memory side; it
       fails). Through the partition-mask rule it does not exercise eviction under concurrent
       misses with every way allowed. ``mshr_reuse`` and ``evict_serial``, phase 3 (stale MSHR
       entries), read twice the ways' lines one at a time and nothing checks that the batch's
       lines left the cache: if they stay, the re-reads hit, the case is not reached and the
       test still passes.
   * - Error-handling example
     - The platform hooks of ``sw/axl_l2c_err_example.c`` are plain functions in the example
       file, so a platform supplies its own only by editing it.
   * - Prefetcher
     - The credit rule reads the bank's free MSHR count one cycle old; prefetches on their way
       (about eight cycles) are not in it, so a bank may receive more than it can take. The bank
       then drops them and answers ``pf_drop``; the line is issued again only then, so the
       prefetch arrives later than planned.
   * - Prefetcher
     - Past the banks' MSHR capacity (the demand rate times the line latency above the MSHRs
       that the reserve leaves) the hit rate collapses rather than degrades: demand misses hold
       the MSHRs and prefetches find none free.
   * - Prefetcher
     - A bank event that finds its two-entry intake queue full is lost. A descending stream
       trains again in each page (two demand lines); a confirmed ascending one runs ahead into
       the next page (``pf.rst``, "Page and window rule"). If the demand's first event in the
       next page is lost and the next one lands past the continuation window, the stream's
       run-ahead is lost and a new stream trains there. Lines are fetched past a stream's end
       (577 refills for 513 demand lines in ``gateway/perf_prefetch_cross`` seed 3). With the
       donor floor (``need``), when the needs of the valid streams add up to more than the
       budget a new stream starts below its need and climbs one line per event. A prefetch
       whose refill is answered with an error gives that error to a demand read merged into its
       MSHR, as for any MSHR target. A line that the bank drops four times (one issue and the
       three re-issues of ``pf.rst``) is abandoned and its demand then misses; the bound exists
       because the bank also drops for lasting reasons (no victim way). A new scratchpad window
       waits for the request register to empty, so with ``req_ready_i`` held low the old window
       stays in use. A prefetcher with every way of a partition in the scratchpad cannot be
       reached by legal register writes (``registers.rst`` refuses a ``SPM_WAYS`` that shares a
       way with a ``PART_WAYSn``), so that drop reason is tested in the unit bench only.
       ``pf.rst`` gives the release of a blocked waiting slot, the first cycle without a request
       into a new window and the stop of issue after ``pf_enable`` falls as pipeline stages,
       not cycle counts; the unit bench checks derived bounds (8, 2 and 4 cycles).
   * - Maintenance engine
     - A range of more lines than the cache is walked by set and way with a range compare in the
       bank at S3 (two 34-bit magnitude compares after the tag's ECC correction and the way
       select); that path has not been timed. A filtered range request on a way reserved by an
       MSHR waits for the install of its set whether or not the line in flight lies in the
       range.
   * - Maintenance engine
     - A clean of many dirty lines shares the bank's write-back buffer with live misses; while
       the buffer is full, live requests behind the clean wait in that bank.
   * - Front end
     - A write burst with a faulty WLAST answers SLVERR, but the lines of a multi-line burst
       that were issued before the faulty beat stay written (``fe.rst``, "WLAST check and
       recovery"); only a burst whose fault is seen before its first line request writes
       nothing. A requester that sends other than AWLEN+1 beats misaligns the port's later
       bursts (outside the AXI protocol).
   * - Front end
     - The R channel is fed from the response through up to eight bypass candidates and a
       one-cycle late bypass (``fe.rst``): ``make synth-units SYNTH_UNITS=port_fe`` gives
       +222.4 ps worst slack (``rsp_i`` to ``r_data_o``, an input-to-output path) and +382.3 ps
       register to register before placement; a hierarchical Controller run of the front end
       alone (outside make, ``fe.rst``) gives +153.2 ps, the allocation into the candidate
       registers and the eight tag compares from ``rsp_i``. The candidates cost about 10,800
       cells per Gateway port over a four-candidate form, which lost hit bandwidth under misses
       (0.927 against 0.998, seed 1).
   * - Front end
     - Area: the reorder buffer's line storage (16,384 bits per port) is on 12
       ``fakeregfile_32x46`` per port on ASAP7 and the AR queue on two; the slot attributes, the
       predecessor pointers and the write response table are gated flops.
   * - Front end
     - A third AR waits behind the two split contexts in AR order: a long burst followed by a
       second burst of its own ID holds up the ARs of other IDs behind them until the long burst
       is split (``fe.rst``, "Split contexts and the slot allocation rule").
   * - Crossbar
     - A requester stops when every entry of its header buffer (16 for a Gateway port, 8 for
       the prefetcher and the maintenance engine) holds a waiting request or, for a write, when
       a write of it already waits for that bank (bounded head-of-line blocking). The QoS
       class that sets a requester's credits is that of its head at the start of a round; a
       request that arrives later with a higher class waits for the next round to get more
       credits. The starvation bound (1,206 transfers of a bank on Gateway) is loose. The
       prefetcher's and the maintenance engine's requests take one cycle more than a port's
       (input register that stores their bank). The crossbar takes 20,786 um2 of standard
       cells on Gateway (``make synth-units``, ``xbar.rst``, "Timing"), 5,919 um2 and 47,982
       cells more than with the earlier queues of two entries per requester and bank, most of
       it the selection of each requester's head for each bank from its 16 entries; that
       selection is in series with the bank arbiter's QoS compare (register-to-register slack
       +763.7 ps before placement). No placement run of the Gateway crossbar: wire delay of the
       head selection and of the 640-bit data selection across four banks is not known.
   * - Memory-side manager
     - The wait table has four entries (two on Controller): a fifth refill that waits for an
       earlier write-back of its line stays in the accept register and holds the refills behind
       it until a table entry frees.
   * - Register block
     - Resetting one clock domain alone during an access may lose that access. ``HASH_MASKn``
       writes are not checked against the cache being empty (software rule, ``registers.rst``).
   * - Register block, injection
     - An armed injection whose array write never comes (an ``AT_SETWAY`` set that is not
       written) stays pending until reset; there is no cancel, and every further ``ARM`` fails.
   * - Register block, scratchpad drain
     - The drain command's completion is found by counting the commands ahead of it; this holds
       only while the engine completes commands in the order taken (asserted). A failed
       write-back during the drain is reported in ``MNT_RESULT`` but the ways enter the
       scratchpad anyway.
   * - Register block, PMU
     - One shadow register serves every ``PMUn_CNT_HI``: a LO read of another counter between a
       LO and HI read changes the high half returned. Occupancy counts wrap rather than
       saturate and rely on the banks reporting every install and departure once; they are not
       cleared by ``PMU_CTRL.RESET``.
   * - MSHR line buffer (``axl_mshr``)
     - Two RAMs per bank, each 12 ``fakeregfile_32x46`` macros: Gateway uses 16 of their 32
       words, Controller 4 (24 macros for eight lines), the smoke point 8. The read for S4 is
       addressed in S3, or from the MSHR file's own CRIT encoder when S3 is empty, so the macros'
       read address is a combinational path from the fill beat register through the CRIT ready
       logic; the S4 line is the macro's read data through a bypass select and the merged-byte
       select into the S4 write path. Neither path is reported on its own; in ``make synth
       SYNTH_TOPS=controller`` on the RTL of commits ``0859549`` and ``79c4fad`` (the same bank
       RTL as now) the worst setup path of the whole top ran from the fill beat register into
       the MSHR file (``bbyp_valid_q``, -274.9 ps; ``ppoison_q`` through the refill byte enable
       ``beat_be``, one ``INVx1`` driving 72 loads, -922.1 ps), and on commit ``fb0e79e`` that
       path is not the worst (``synthesis.rst``, "Results of this version, Controller"):
       synthesis does not buffer, so the slack of this fanout depends on the mapping. The write RAM's bypass
       register is 576 flops per bank.
   * - Write-back data on RAM, Controller and smoke point
     - The change from gated flops to the RAM (``bank.rst``, "Data store") ran in the bank unit
       tests of Controller and the smoke point (``tb_axl_bank_ctl``, ``tb_axl_bank_smoke``,
       seed 2); the top-level lists of both configurations ran on the MSHR change before it, not
       on this one. Controller now has 13 mostly empty macros (2 of 32 words) for 1,168 flops.
   * - Depths from the configuration
     - Built for the bank (``axl_bank_pkg``: ``wait_depth``, ``wds_depth``, ``wmb_depth``,
       ``amo_miss_depth``; ``bank.rst``): Controller's wait table has 4 entries (2 before), its
       merge buffer 3 (4 before), every bank tracks two or more atomic misses (one before). Not
       derived smaller: the PMU's eight 48-bit counters and the error record queue's four
       entries, which the register map and its tests fix on every configuration
       (``registers.rst``), so Controller's register block keeps their cost; the response queue
       (6), which follows the pipeline depth. Gateway's wait table stays at 8 of its 16 MSHRs
       (the record index is 3 bits); no Gateway occupancy figure was taken.
   * - Atomic S6 register (``axl_amo``)
     - Built: S6 holds the 8-byte ALU's word, operands and command (243 bits) instead of the
       line (753 bits); the atomic writes its line into the merge buffer at S5 and its result
       word at S6, and a corrected line is written at S5. Not synthesized: no cell or slack
       figure of the change exists. An atomic directly behind an atomic of another set now
       waits one cycle at S1 (it passed before).
   * - Bank S3/S4 timing, register slices
     - Not built: the S3 decision in one stage (tag decode, compare, victim choice, resource
       checks and their fan-out), the unregistered data macros' write data, the CRIT path from
       S1 into the S4 register, and the optional per-channel register slices at the
       subordinate and manager ports.
   * - Controller whole top, ``make synth``
     - Missed (``synthesis.rst``, "Results of this version, Controller"; ``make synth
       SYNTH_TOPS=controller`` on the RTL of commit ``fb0e79e``, with the present constraints;
       targets: ``synthesis.rst``, "Sign-off targets"): 189,662 cells against at most 60,000
       (3.2 times; 220,278 on the RTL of commit ``036b452`` with the earlier constraints, 409,582
       in the first attempt); unit instances over 40,000 cells: the bank 66,344 and the port
       front ends 43,764 and 44,097; setup at ``WC`` +136.2 ps worst, register to register
       (the S3 tag word into the wait table), and +168.7 ps on the macro read paths, against at
       least +200 ps (no negative slack). Hold at ``BC`` before layout: -9.0 ps (the input
       ``s_axi_arid_i`` straight into the AR queue macro's ``wdata_in`` under the 32 ps minimum
       input delay), register to register -2.3 ps. Synthesis neither buffers nor resizes: two
       earlier runs on the same bank RTL gave -274.9 and -922.1 ps on the MSHR file's refill
       byte enables, so the pre-layout worst slack is that of one mapping; whether the layout
       flow's repair closes the bank's paths is not known (the bank is not laid out).
   * - Gateway whole top, ``make synth``
     - Not measured on the present RTL: the first run stayed in Yosys's FSM passes for over
       half an hour and was stopped (``synthesis.rst``, "Results of this version, Gateway"); the
       registers Yosys extracted as state machines now keep their written encoding, and no run
       on the later RTL has a result. First attempt, on the earlier RTL ("Results, Gateway
       (earlier RTL)"), against the targets of ``synthesis.rst``, "Sign-off targets": 1,818,832
       cells against at most 400,000; standard-cell area 249,930 um2 against at most a third of
       the 450,450 um2 of macros; setup -327.2 ps, -277.4 ps register to register; hold -1.3 ps
       before layout. With the MSHR line buffer in RAM the hierarchical read has 4,803 modules
       instead of 17,043, and a run finished the flow's hierarchical pre-pass where the earlier
       one stayed; that run has no recorded result (``synthesis.rst``, "Module count of the
       hierarchical read (Gateway)").
   * - Timing
     - ``make synth-units`` (``synthesis.rst``) synthesizes and times each Gateway unit alone at the
       slow corner before layout (ideal clocks, no wire delay): in the run recorded there all seven
       met 500 MHz, the bank by only +9.3 ps (S4 tag write: the MSHR install-line select through the
       shared tag encoder into the 16 ways' tag macros, high fanout); the bank's later figures are
       in "Bank timing fixes" above. Those figures predate the current RTL (not rerun), and only
       the register block was run outside Gateway. The Controller whole top was synthesized and
       timed (``make synth SYNTH_TOPS=controller``, RTL of commit ``fb0e79e``: setup at ``WC``,
       hold at ``BC``, ideal clocks, no wire delay; "Controller whole top" above), so its paths
       between units are timed there before layout; the Gateway whole top was not synthesized on
       the present RTL. Layout with real clocks ran unit by unit only (``make pnr``: ``maint``
       and ``mem_mgr`` routed and timed at ``WC`` and ``BC``, the others as "``make pnr``" above
       says); no whole top is laid out, so
       wire delay and clock skew between units are timed nowhere, and in the unit layouts the
       paths between units are bounded by the port budgets of ``synthesis.rst``,
       "Constraints". The 727-bit request select of the crossbar and the 32-way selects of the
       reorder buffer are the wire-delay risks.
   * - QoS test (``qos_share``)
     - Measures the share with reads only: no setting saturates the bank with writes (a port
       holds one waiting write per bank, so a write share is capped by the front end, not by the
       arbiter) and none includes the prefetcher or the maintenance engine as a requester. The
       wait it checks against the starvation bound is counted in first R beats at the AXI side,
       from the later of a read's AR and its port's previous first R beat (taken as the start of
       its head time), not at the crossbar's bank request handshake.
   * - Verification environment
     - Race cover points (``axl_bank_race_mon``): ``clean_wr_hit`` counts the first write-back
       of line L handed over within 2,048 cycles of a clean of L as the clean's (a clean of a
       line that is not dirty hands none over; a victim write-back of L in that window would be
       taken for the clean's); ``victim_remiss_wb`` takes every whole-line write-back that is not
       a clean's for a victim; ``spm_drain_dirty`` pairs each maintenance strobe at S5 with the
       oldest accepted set/way maintenance request (a replay that reorders them would
       misattribute one) and counts the drain's pushes of a way when that way enters
       ``spm_ways`` within 4,096 cycles of the bank's last SYNC (a software way-mask
       clean-and-invalidate that ends that close before a scratchpad move of the same ways
       would count too). The victim re-miss of ``races`` sweeps its filler count over 2 to 7
       write-backs, since how many the memory side takes while the DRAM refuses them is not
       visible from outside; only the matching iterations hit the race. Write-back buffer full
       and target list full have no observation point on the bank's ports and are not counted.
       On Controller the memory side tracks as many write-backs as the bank has entries (two),
       so a victim is nearly always handed over at once: ``races`` does not reach
       ``victim_remiss`` (an allocation waiting for the hand-over) there and hits
       ``victim_remiss_wb`` instead; in the three lists ``victim_remiss`` came once on
       Controller (``random`` seed 2), the rest from Gateway and the smoke point.

   * - Verification environment
     - ``wlast_chk`` relaxes only the protocol checker's WLAST rule (``chk_wlast_mismatch_ok``:
       counted, not failed) while its mismatches are on the bus; it no longer calls
       ``$assertoff`` (which switched off every assertion of the design and checkers). Run
       without it on Controller, seed 1, no assertion fired; the smoke point and Gateway runs
       without it have not been run.
   * - Verification environment, performance
     - Performance figures are checked on Gateway only (the specification states its targets
       there): on Controller and the smoke point every ``PERF`` line is ``status=INFO``, so a
       slower design, or a prefetcher that never issues (``pf_forced_off`` of
       ``dv/mutants/test_bugs.tsv``), passes every Controller and smoke-point run; on Controller
       ``perf_prefetch`` measures 0% even with the prefetcher working (above). A Gateway figure
       that met its target in the last release fails its test when it misses; a figure that
       drops but still meets the target passes (no regression margin is checked).
   * - Verification environment, X
     - No Verilator run checks X (two-state: ``AXL_ASSERT_KNOWN``, ``$isunknown`` and the
       scoreboard's unknown-byte branches never fire; ``dv/README.rst``, "Unknown values (X)").
       X is checked only after reset on the gate-level netlist in Icarus (``make gatesim``);
       X in data under traffic is checked nowhere.
   * - Verification environment, injections
     - ``inj_random`` accepts SLVERR on a word that a double-bit injection of its bank and word
       index can have reached; once tied to a word, an injection explains every later SLVERR of
       that word, also after a write or invalidation has cleared the poison, and an injection
       whose write never came can explain a SLVERR of any line of its bank at its word index.
       The test does not know which line an injection landed on (the registers do not report
       it).
   * - Verification environment
     - ``race_uncorr`` uses the testbench's storage error injector, not the register-based
       injection (``INJ_CTRL``, ``axl_inj_t``), so it does not exercise the injection path.
   * - Verification environment
     - About 250 pedantic ``slang -Weverything`` warnings (signedness, operand types) remain in
       the testbench; ``make lint`` covers the RTL only.
   * - Deliberate test bugs
     - ``make test-bugs`` runs the table on the smoke configuration, seed 1, only.
       ``mshr_match_alias`` is caught by a design assertion after a hang, not by a data check.
       ``reorder_same_id`` is stopped first by the front end's own assertion; the port checkers
       and agent see it too when run with a raised error limit.
   * - Register block unit test
     - Not checked: an event in the ``clk_i`` cycle of the clear of its ``IRQ_STATUS`` bit, and
       a record in the cycle of an ``ERR_CE_COUNTk`` clear (the test reads no internal signal,
       so the cycle in which an access executes is not known); the 48-bit wrap, ``PMU_OVF``
       and the carries at bits 24 (between the two halves of a counter step) and 32 (into
       ``PMUn_CNT_HI``): the map has no preload, and a count to 2^24 takes 2^22 cycles on four
       banks, too long for the unit test; the access latency table
       of ``registers.rst`` (printed as a ``PERF`` line, not compared).
   * - Register block, resets
     - ``registers.rst`` says that a reset of one domain alone may lose an access in flight,
       but not whether ``PREADY`` is then returned: if the core domain is reset while the
       request is in the crossing, the APB side can wait for ever (only ``presetn_i`` ends the
       access). The unit test counts the reads that stalled this way and recovers with
       ``presetn_i``; it does not fail on them.
   * - Bank unit test
     - Invalidate is checked on an idle bank only; replacement order and the partition victim
       choice are checked only through data; atomics are kept out of the refill-error phase.
   * - Bank
     - A request that must wait is parked in the wait table (``bank.rst``, "Wait table"); with the
       table full (8 entries on Gateway and the smoke point, 4 on Controller) it holds the request
       window and no other request passes S3 meanwhile. Occupancy was measured on Controller only
       (``bank.rst``, "Wait table occupancy").
   * - Bank
     - A clean of an absent line that waited for another write-back of its line (a victim or a
       write around) is answered OKAY even if that write-back was answered with an error (the
       error record reports it); only a clean that pushed the line itself, and a SYNC, carry the
       write-back's response.
   * - Bank
     - Error records are queued four deep per bank: more than four records arriving faster than
       one per cycle lose the newest (the next record leaving has ``ovf``); a hot poisoned line
       or uncorrectable tag is reported at every access and can fill the queue. In-place tag
       correction fixes only the lowest faulty way, and only when the operation writes no tag
       itself; in-place data correction (and the marking of a fresh double-bit error with the
       poison mark) is skipped when the merge buffer has no spare entry or its write port is
       busy (a later access or scrub step does it). An atomic whose operand word is poisoned
       answers SLVERR and writes nothing. Invalidation does not rewrite the data word of the
       line. An uncorrectable tag stays in the array until its way is allocated again.
   * - Bank, poison
     - The poison mark protects against one further upset of a poisoned word; two more upsets
       may decode as a correctable word (beyond SECDED, as for three upsets of a good word). A
       fresh double-bit error is only as robust as SECDED until an access or scrub step
       rewrites it with the mark. Refill errors (SLVERR, DECERR) are answered to the targets
       but give no error record; only a fill with poisoned words gives ``AXL_ERR_MEM_READ``.
   * - Bank, error injection
     - An injection armed while the bank writes nothing stays armed; an ``at_setway`` injection
       whose (set, way) is never written again stays armed until the next command.
   * - Bank unit benches, directed checks
     - The bank bench's directed checks put their sets at fixed offsets from random hot sets, so
       on some seeds two checks share a set. The failed-refill cases (each cleans its set first:
       the allocation's dirty victim is legally written back, which the old expectation of no
       write-back missed on ``unit/tb_axl_bank_ctl`` seed 4, now in the list) and the wait checks
       (their own rounds of lines) are protected; other pairs, such as the prefetch-drop and the
       clean checks, could still meet on a seed not yet run. ``run_random`` lifts a
       whole-channel stall of its last profile once the profile's length has run, so the drain
       that follows no longer inherits it (the old bench deadlocked in "drain before errors" on
       ``unit/tb_axl_bank_ctl`` seed 105 with ``+reqs=2000``). A 200-seed scan at
       ``+reqs=2000`` ran on Controller only; Gateway and the smoke point ran seeds 1 to 6.
   * - Bank, parked atomics
     - An atomic miss that parks because every entry of the atomic miss table is taken wakes
       when one is free (wake reason ``amo``), no longer at every FILL; the repeated parks this
       removes were not counted again on this RTL. An entry whose refill failed stays taken until
       an atomic of its line commits at S3; the atomic that allocated it always replays, so it
       is freed, but while it waits the table has one entry fewer.
   * - Bank, tag arrays
     - Every configuration's tag array is one single-port RAM, Controller's too: in the cycle in
       which a tag write lands no FILL or scrub step, and no request of another set than the
       written one, is issued at S1. A bit upset in the
       array between an operation's tag read of that set and its tag write is overwritten by that
       write (``bank.rst``, "Tag word read-modify-write").
   * - Bank
     - After reset the banks are not ready for ``Sets * Ways + 1`` cycles (4,097 on Gateway):
       the reset sweep clears tag and data arrays one (set, way) per cycle.
   * - Scrubber
     - ``scrub`` drives the dropped-step path (its phase 1) and urgent steps (phases 5 and 6).
       Three branches of ``axl_scrub`` stay unreached at the top level: ``interval_i == 0``
       (the register refuses ``SCRUB_INTERVAL`` = 0 with PSLVERR), the saturation of the
       interval counter (a step is due at ``cnt + 1 >= interval``, so the 16-bit count never
       reaches its maximum) and the saturation of the step's age (a step waiting at S1 at the
       age limit of 255 cycles while fills, fill targets or maintenance answers take S1; phase
       6 reaches it on Gateway, seed 1, not on Controller).

   * - Bank ECC unit test
     - Errors are injected only into an idle bank: errors meeting live traffic and a
       double-bit error on a line that a clean-and-invalidate writes back are not tested.
       ``err_queue`` overflows the record queue with records of the S5, write-back and S4
       sources in one cycle and checks the drops, ``ovf`` and the order of the records that
       leave, but not which record a drop loses (the newest, by ``bank.rst``) nor the queue's
       depth exactly: the bench does not model the cycle in which each record arrives. At the
       top level the race "an uncorrectable error on a dirty victim during
       eviction" is driven only by ``race_uncorr``, with the testbench's storage injector.
   * - Feature tests
     - The exclusive model accepts either outcome within two cycles of the monitor's check, the
       window that ``fe.rst`` admits. Atomics from different ports that overlap are checked
       against any old value an overlapping write allows; only the concurrent phase of
       ``atomics`` checks the serial order strictly. The maintenance interrupt is checked
       through ``IRQ_STATUS`` in ``maint``.
   * - Prefetcher unit test
     - Directed only, written from ``pf.rst`` (``doc/test_plan.rst``, "Unit tests"); it has no
       random traffic, no intake drops, no reset under traffic, and does not exercise the page
       continuation (CONT), retraining, the donor of depth, the aggressive hint, stream
       replacement under ``pf_streams`` or a ``pf_max_depth`` below the configuration's
       maximum. Start depths are checked at gaps of 29, 45 and 100 cycles only, away from the
       steps of ``floor(160 / gap)`` (the age counted by the unit may differ from the bench's
       gap by a cycle). The end-of-run check that the ``pmu_pf_issued_o`` strobes equal the
       request handshakes cannot fail alone (the per-cycle check fails first); no handshake
       happens at the edge that releases reset.
   * - Bank unit tests
     - The exclusive checks and the wait-table bound are directed on a quiet bank; the random
       traffic sends no exclusive accesses and no SYNC, and its clean responses are checked
       only against the write-back acknowledgements that could explain an error (an OKAY
       answer to a clean whose write-back failed is caught only by the directed checks).
   * - Scoreboard
     - Atomic serialization is strict only for bytes whose returned old value names exactly one
       write (the same byte value written by two candidate writes leaves that byte unordered);
       an AtomicStore returns no old value, so its place in the order is not checked, and with
       more than 65,536 possible old values its result is bounded byte by byte. A non-matching
       AtomicCompare is treated as "may have cleared" a reservation (the documents do not say).
       The exclusive model takes a reservation when the exclusive read completes, so two
       exclusive sequences of one ID in flight at once are not checked (the generator avoids
       that stimulus). Coherence-order facts are derived per byte, not across the bytes of one
       access. A poisoned word whose line was invalidated, or held across a reset, may answer
       either way until a full-line write of its line (the model does not know whether the
       line was written back with its poison first).
   * - Scoreboard and DRAM image
     - After a reset or a reported invalidation a byte may hold any value ever written to it
       through the cache, so the DRAM image check at those points rejects only values never
       written there; which value is right is fixed by the first read.
   * - Error injector
     - It flips bits of the flop models of the RAM wrappers only (not with ``AXL_ASAP7``); a later
       write of the word by the design overwrites the flip, and a line still in the write merge
       buffer is served from there.
   * - Code duplication
     - The synthesis wrappers in ``syn/wrap/`` repeat the same configuration parameter block,
       which should move into one shared include. The ASAP7 two-port RAM wrapper (``axl_ram_2p_asap7``)
       repeats the width and depth tiling of the one-port one (``axl_ram_1p_asap7``), and the
       register-file macro model repeats the array of the fakeram model; the three
       ``fakeregfile_*`` black boxes share one port list (the macros' fixed names and widths). The manager-port interface
       ``axl_axi_dram_if`` repeats most of ``axl_axi_if`` because slang rejects a signal that is
       both a clocking-block output and continuously assigned.
   * - Code duplication, request command records
     - The command part of ``axl_req_t`` (every field but write data, strobes and the atomic
       compare value) is declared three times: the front end's request-register header
       (``axl_fe_pkg``), the crossbar's header (``axl_xbar_pkg``) and the bank's request record
       (``axl_bk_req_t`` of ``axl_bank_pkg``, with the write data store index and ``full_line``),
       each with its own split and join functions (``duplicates --change``). The bank's record has
       an elaboration check of its width against ``axl_req_t``; the three should become one
       command record of ``axl_pkg`` that ``axl_req_t`` contains. ``axl_fifo_ram`` repeats the
       pointer and count logic of ``axl_fifo``, and the crossbar's bank stage
       (``axl_xbar_stage``) the occupancy logic of ``axl_spill_reg``.
   * - Code duplication, arbiters
     - The proof and proof bench of ``axl_qos_wrr_arb`` (the crossbar's arbiter) repeat parts of
       those of ``axl_rr_arb`` (``duplicates --change``; measured before the unused plain
       weighted arbiter ``axl_wrr_arb`` was removed with its unit test and proofs). The register
       offsets package
       ``axl_regs_map_pkg.sv`` is generated and repeats one shape per register by design.
   * - Coding standard, bank and front end
     - ``rtl/bank/axl_bank.sv`` is 1,520 lines (1,266 without comments and blank lines) after
       the S5 datapath (``axl_bank_s5``), the error and event outputs (``axl_bank_evt``) and the
       write data store (``axl_bank_wds``) moved into modules of their own; most of the rest is
       instances, declarations and assertions, but the stage registers, S4 control and the fill
       and critical-beat paths are still in it: over the standard's "about 600 lines of logic"
       by line count.
   * - Simulation time of the clock gates
     - Every gated register group is a clock of its own in Verilator: with the gates of the
       common cells only, ``gateway/perf_hit_bw`` took about 24% and ``gateway/random`` about
       18% more CPU time (``common_cells.rst``); the gates of the units add to it (not measured
       on their own; the CI figures of this list are for the whole design).
   * - Performance figures and stimulus
     - The figures of the performance tests move by a few hundredths with small timing
       changes of the design (``gateway/perf_hit_under_miss`` seeds 1 to 5 spread over 0.96 to
       0.999 on one RTL). ``perf_miss_bw`` and ``perf_miss_bw_dirty`` measure a fixed number of
       lines from the first to the last R beat, so the split of those lines between the manager
       ports bounds their figure on some seeds; ``perf_miss_bw_steady`` measures a window of
       steady state instead, over the seeds of ``tests_gateway.list``. Until this release the RAM models'
       initial fill drew from the simulator's random stream, so any added RAM changed every
       test's stimulus; the models now fill from a generator of their own
       (``axl_pkg::sim_ram_seed``), which changed the stimulus of every test once.
   * - Timing, paths of the whole top
     - The Controller whole top is synthesized and timed (``make synth SYNTH_TOPS=controller``,
       RTL of commit ``fb0e79e``, "Controller whole top" above): setup at ``WC`` before layout
       has no negative slack, +136.2 ps at worst, under the +200 ps target. The slack of the critical-beat decision, the CRIT operation's S1-to-S4
       entry, the manager's accept-register bypass, the S3 range compare and the exclusive slot
       room check is not recorded path by path for that run (the per-unit worst slacks are in
       ``synthesis.rst``, "Results of this version, Controller"). On Gateway these paths are
       timed only in the per-unit runs of the units' documents, not on the whole top of the
       present RTL.
   * - Crossbar with one bank, request ready
     - With one bank no queue is built (``xbar.rst``, "Queues per requester"), so a
       requester's ``req_ready_o`` is the bank arbiter's take: a path from the bank's request
       register state and the requesters' request registers through ``axl_qos_wrr_arb`` into
       the front end's request register enables and payload-store pop. It starts and ends at
       flops but crosses two units; not timed on a whole top of this RTL.
   * - Crossbar response register
     - The response register is a plain register, so ``bank_rsp_ready_o`` depends on the
       requester's ``rsp_ready_i`` in the same cycle. Every requester holds it high (the front
       ends, the prefetcher, the maintenance engine); a requester that lowered it would stall
       its banks' response queues directly, with no skid entry between.
   * - Reorder buffer, bypass candidates
     - ``cfg_rob_cand`` registers (two per bank: two on Controller) take a waiting head slot
       one cycle after its allocation, from registered state only. When every register holds a
       head slot that still waits (a miss, say), a hit response of another ID does not bypass:
       it takes the late bypass (one cycle more) or the storage path. The Controller figures of
       the tree with two candidates are in ``fe.rst`` ("Verification status"); Gateway keeps
       eight candidates and also lost the load of a slot in its allocation cycle; its
       performance figures on this tree equal those of the last release (``fe.rst``).
   * - Request command record
     - ``axl_req_cmd_t`` carries the bank's ``wd`` and ``full_line`` (5 bits) through the front
       end and the crossbar as constant zeros: they cost no logic only where synthesis
       propagates the constants into the registers that hold them.
   * - Maintenance engine, filtered walk
     - A filtered (range larger than the cache) set/way request that meets a way reserved by an
       MSHR waits for the install even when the incoming line lies outside the range.
   * - Prefetcher, retraining
     - After an entry is retrained far away with lines still in flight it issues nothing until
       they complete (``pf.rst``, the hold rule that keeps a line from being issued twice); and
       an ascending confirmation after such a retraining keeps the stream's pointer ahead of the
       demand pointer, so the lines between the two are not prefetched.
   * - Poison, writes around the cache
     - The cache's poison rule (only a full-line write clears) covers lines in the cache. A write
       that goes around it (a non-allocating write miss) and the pending bytes of a failed refill
       are sent with their strobes and no poison, so the poison of the words they write is
       memory's: the test bench's DRAM model clears a 64-bit granule written whole without
       poison, so a whole-word write around the cache repairs a word in memory that the same
       write would leave poisoned in the cache.
   * - Poison, repair of a scratchpad line
     - A scratchpad line, which is never invalidated, loses the poison of its words only through
       a full-line write (one request with all 64 strobes: a burst that covers the line with
       every strobe set); a port that cannot write a whole line in one burst (or software that
       writes it in parts) cannot repair it without moving the way out of the scratchpad.
   * - Maintenance, set/way commands
     - A set/way command now ends with one SYNC per bank (``maint.rst``): its completion waits for
       every write-back that any bank accepted before the SYNC, not only those of its line, so
       under heavy write-back traffic a single set/way clean takes a write round trip or more. A
       set/way request itself is answered without looking at the write-backs of its line.
   * - Bank, clean of a line with a write-back in flight
     - A clean by address that waits for an older write-back of its line parks in the wait table
       with the wake-up reason of a freed write-back entry, so it is replayed at every hand-over
       or acknowledgement in the bank, not only at that of its own line, and parks again until
       its line's write-back is acknowledged.
   * - Exclusive accesses, scratchpad window moved
     - The reservation table keys scratchpad and cacheable reservations by line address alone.
       Changing ``SPM_BASE`` or ``SPM_WAYS`` while exclusive sequences to the affected lines are
       open leaves their outcome undefined (a reservation taken in one bank while the line was
       cacheable and one taken in another while it was in the window are not related).
   * - Exclusive accesses, failed write
     - The reference model keeps a reservation after a failed exclusive write, while ``fe.rst``
       says the front end's check consumes the slot; the documents do not settle which the AXI
       rules require, and the stimulus does not reach the case (a failed exclusive write
       followed by a second exclusive write of the same slot without a new exclusive read).
   * - Reference model, poison of a word written whole
     - The scoreboard does not tell the model whether a write went around the cache (where the
       DRAM model's AMBA 5 rule clears a word written whole) or was performed in it (where the
       word stays poisoned), so after a write of a whole poisoned word that is not a full-line
       write the model accepts SLVERR or OKAY for it; ``poison_merge``, ``poison_partial``,
       ``poison_spm`` and ``poison_evict`` check that case by their own response checks. The model recognizes a full-line write as
       one burst naming all eight words of a line (``word_overwritten``, keyed by the burst's AW
       and B cycles: two bursts with the same two cycles would be taken as one), and takes a
       WRAP burst that covers a line in two pieces as a full-line write.
   * - Reference model, exclusive read answered DECERR
     - A one-line exclusive read of a scratchpad line beyond the scratchpad ways takes the ID's
       reservation in the model, while the front end takes none; no test sends one.
   * - Clean after write-back, observation
     - ``maint_clean_wb`` sees a write-back complete when the DRAM model presents its B (the
       model applies the write then), not at the B handshake, and a command complete at the
       first ``MNT_STATUS`` read that counts it (tens of cycles late); a completion between B
       presentation and handshake is not caught. The younger clean of a present clean line whose
       write-back is in flight is hidden at the top by in-order completion; no bank unit test
       checks that answer on its own.
   * - Atomics with no cacheable way
     - The SLVERR of a request with no allowed way (every way scratchpad, ``bank.rst``,
       "Replacement") is reached by no test: the register rules keep a non-zero partition mask
       disjoint from ``SPM_WAYS``, so the top cannot reach it, and no bank unit test drives it.
   * - Prefetcher, age against the demand gap
     - In a ``pf_age`` run with two demand reads 66 cycles apart (submission to submission,
       Controller, seed 1) the stream was confirmed with a start depth of 4, the depth of an age
       of 41 to 53 cycles, not 3; the test now uses gaps of 100 and 130 cycles below the
       saturation. Whether the age lags the port-side gap by the events' path or by more was not
       examined.
   * - Build, optimization level of the models
     - The testbench models compile at ``-O1`` (``VL_TB_OPT``, Verilator's default is ``-Os``).
       Measured on the Controller testbench with coverage, the two builds side by side on the
       same 8-core, 23 GB machine: the C++ step took 305 s at ``-O1`` against 936 s at ``-Os``, and
       ``random``, ``perf_miss_bw``, ``smoke`` and ``perf_prefetch`` (seed 1) took 10, 5, 1 and
       2 s against 11, 6, 0 and 2 s. The longer Gateway runs were not compared at the two
       levels.
   * - Build, compile units of a testbench
     - Verilator concatenates its small files into ``VL_OUTPUT_GROUPS`` (16) compiles; its large
       files (the design's splits) stay compiles of their own. Every compile loads the
       precompiled header (145 MB on Controller, about 1.8 CPU seconds a load), so that one
       compile per file (``--output-groups 0``, 405 on Controller) spent more CPU on that than on
       code: the Controller testbench's generated C++ (make test's options, ``-O1``, coverage,
       compiler cache off) took 375 CPU s in 50 compiles with 16 groups against about 1,130 in
       405 (115 files measured, the rest estimated from every fourth file;
       ``test_plan.rst``, "CI time"). Measured on Controller only; the other configurations'
       builds were not measured with groups. A group of small files is one compile: a change in
       one of them recompiles its group (a test-bug row on a test class), about 10 CPU s at
       ``-O1``. Many large compiles side by side need memory: on the 8-core, 23 GB machine free
       memory reached zero during the clean-clone run of the previous release (other builds
       beside it).
   * - Build recipe and ``make -n``
     - The testbench and unit-bench build recipes call Verilator's makefile through ``$(MAKE)``
       (so that it shares the job slots), and make runs such a recipe line even under ``-n``:
       ``make -n test`` runs Verilator and the C++ compiles of every stale build.
   * - Wall-clock limit of a run
     - ``TEST_TIMEOUT`` (900 s) is wall-clock time: on a heavily loaded machine (a load average
       of 50 on 8 cores, for example) a long run can reach it without any fault, and the run
       fails.

Coverage below target
---------------------

Line and branch figures of ``make coverage`` (top-level runs of ``make test`` per configuration,
after the exclusions of ``dv/coverage/exclusions.txt``) below the specification's 90% on a gated
configuration. ``make coverage`` reports each row below as a known miss and fails on any other
figure below the target, and on a row that is no longer a miss.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Measured (``make coverage``) and reason
   * - ``line repl gateway``
     - 85.7% (12 of 14): the replacement state split into several arrays of at most 4,096 bits
       (``gen_ram_chunks`` of ``axl_repl``) is built only where the state of a bank exceeds 4,096
       bits; of the configurations only the test-only ``bank1m`` (one bank of 16 ways, 1 MiB;
       ``cfg.mk``, ``dv/tests/tests_bank1m.list``) has it, and its runs pass, but the gate counts
       the runs of Gateway and Controller only, whose banks build one array.
   * - ``line repl controller``
     - 85.7% (12 of 14), as ``line repl gateway``.
   * - ``branch pkg gateway``
     - 50.0% (3 of 6; ``.ci/run`` on this release): the bank-select comparison of ``bank_hash`` (``i < sel_w``) is constant
       in one configuration (always true on Gateway, always false on Controller; both branches
       are taken over all runs), and the plusarg test of ``sim_ram_seed`` (simulation only, the
       RAM models' initial fill) always finds ``+seed``, which every run passes.
   * - ``branch pkg controller``
     - 50.0% (3 of 6), as ``branch pkg gateway``.
   * - ``branch xbar gateway``
     - 89.5% (34 of 38; ``.ci/run`` on this release): branches whose condition is constant in a
       configuration or an instance. The response register of each requester (``axl_xbar.sv``,
       ``gen_requester``) loads when it is empty or its requester takes the response, and every
       requester holds its response ready high, so the arms for a held response
       (``rsp_stage_ready`` low: the ``else`` of the load and of ``rsp_take``) are never taken;
       ``req_bank_of`` tests ``NumBanks == 1``, constant per configuration; and one point is in
       the simulation-only order check of ``axl_xbar_voq`` (the ``foreach`` that counts the
       waiting operations with data), not in the design. The fix is in the RTL (the response
       register loaded every cycle with an assertion on the requester's ready, and the constant
       conditions as generate blocks or masks), not done in this release.
   * - ``branch xbar controller``
     - 86.4% (19 of 22; ``.ci/run`` on this release), as ``branch xbar gateway``, without the
       order check (one bank builds no order queue); and with one bank the pass-through data arm
       ``HasData ? in_data_i : '0`` of ``axl_xbar_voq`` is constant per instance.

Cover points not hit
--------------------

Covergroup bins that no run of ``make test`` hits. ``make coverage`` fails on a bin never hit
unless a row below matches it (the pattern in the first column is a Perl regular expression on
the bin's name as the report prints it), and on a row that matches no unhit bin.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin pattern
     - Reason
   * - ``x_burst_len\.fixed_x_``
     - FIXED bursts are refused with SLVERR; ``errors`` sends them at a few lengths only, not
       every length class.
   * - ``x_burst_size\.fixed_x_``
     - FIXED bursts are refused; ``errors`` sends them at full width only.
   * - ``x_burst_len\.wrap_x_l(17_255|256)$``
     - WRAP lengths above 16 are illegal; ``errors`` does not send them at these lengths.

Races below target
------------------

The specification's five races with fewer than 100 hits in a shipped configuration
(``make coverage``; ``dv/scripts/coverage.sh`` reads this section). A race below 100 hits on
Gateway or Controller fails ``make coverage`` unless a row of a table here names it
(``<race> <configuration>`` in the first column); a row whose race reaches 100 fails too.
Race 1 counts the bins ``victim_remiss`` and ``victim_remiss_wb`` together. None at present:
the race tests alone (``races``, ``race_spm``, ``race_uncorr``, seed 1) give every race at least
100 hits on Gateway and Controller (``test_plan.rst``, "Races of the specification").
