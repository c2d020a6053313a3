# Axial-L2C

Axial-L2C is a non-blocking, banked, write-back shared L2 system cache of 16 KiB to 1 MiB,
written in SystemVerilog. It sits between the L1 caches, DMA engines and accelerators of an SoC
and the DRAM controller: up to four AXI4 subordinate ports toward the requesters, one or two
AXI4 manager ports toward memory, an APB4 register port in its own clock domain, and level
interrupts for errors and maintenance completion. One parameterized RTL source serves the two
shipped configurations, `gateway` and `controller`; a third point, `smoke`, is linted,
elaborated and tested beside them.

```
   AXI4 subordinate ports (1..4)                          APB4 (pclk_i)
     |        |        |        |                              |
   +----+   +----+   +----+   +----+   axl_port_fe     +--------------+
   | FE |   | FE |   | FE |   | FE |   32-entry ROB,   |   axl_regs   |-- irq_err_o
   +----+   +----+   +----+   +----+   exclusive slots | CDC, error   |-- irq_maint_o
     |   line requests / responses   |                 | records, PMU,|
   +----------------------------------+  +--------+    | injection    |
   | axl_xbar: XOR bank hash, header  |--| axl_pf |    +--------------+
   | buffer per requester, QoS WRR    |  +--------+          |
   |                                  |----------------| axl_maint |
   +----------------------------------+                +-----------+
     |        |        |        |
   +------+ +------+ +------+ +------+   axl_bank: 5-stage pipeline, SECDED tag and data arrays,
   | bank | | bank | | bank | | bank |   per-word poison, exclusive reservations at S3, wait table,
   +------+ +------+ +------+ +------+   MSHRs, pseudo-LRU with partition masks, write-back and
     |   refill / fill / write-back  |   write merge buffers, atomics, scrubber
   +---------------+ +---------------+
   | axl_mem_mgr 0 | | axl_mem_mgr 1 |   refill wait table, poison on WUSER/RUSER
   +---------------+ +---------------+
     AXI4 manager ports (1..2) to the DRAM controller
```

## Features

- AXI4 subordinate ports with 6-bit IDs, 32 reads of any legal length and 16 writes outstanding,
  INCR and WRAP bursts (narrow and unaligned), responses in order within an ID and reordered
  across IDs, a 32-entry read reorder buffer whose slots are filled as they free, write
  buffering with byte strobes, WLAST checked against AWLEN (SLVERR on a mismatch).
- Exclusive accesses decided at the bank's ordering point: eight reservation slots per port, a
  reservation table per bank at S3; of competing exclusive writes to one line at most one
  passes, and any write ordered after the reservation fails it; exclusive accesses to the
  scratchpad window follow the same rules (a failed exclusive write changes no memory).
- AMBA 5 atomics (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare) executed in the banks by an
  8-byte ALU: every operation in both endiannesses, AtomicCompare with up to 16 bytes of
  outbound data on 64-bit and 128-bit ports.
- AxUSER carries a 3-bit partition ID and a prefetch hint; the scratchpad window is decoded per
  line.
- Request crossbar with a programmable XOR bank hash, virtual output queues over a header
  buffer per requester shared by its banks (16 entries per Gateway port; built with more than
  one bank), so that requests waiting for a busy bank let the requester's requests to other
  banks pass until every entry holds one, write data carried only for
  operations with data, and a credit-based weighted round-robin per bank whose credits are
  `max(1, weight) << AxQOS[3:2]`, with a starvation bound.
- Banks with a five-stage pipeline (arbitrate, tag read, ECC check and compare, data access,
  respond), same-set hazard replay, a wait table in which requests that wait for an event park
  while requests to other lines pass (order kept per line), write merge buffer with forwarding,
  write-allocate, 16 MSHRs per bank (Gateway) with four secondary targets each, refill beats
  written straight into the MSHR line buffer and the primary read answered from its critical beat
  (early restart), full-line writes without a fill, tree pseudo-LRU within per-partition way masks, a scratchpad split of ways at
  run time, an eight-entry write-back buffer per bank matched against new misses (its data
  entries free at the hand-over to memory; a small record follows each write-back to its
  acknowledgement), tags of all ways of a set in one SRAM word, write data held from acceptance
  to its merge in a RAM store indexed by the request (the request window, pipeline and wait
  table carry the command only).
- Area: line and queue storage in RAM behind the technology wrappers where one read and one
  write per cycle suffice (on the ASAP7 platform's macros: tag and data arrays, reorder-buffer
  lines, the write data store, the response and AR queues, write-back data and replacement
  state on Gateway); register groups that share an enable are clocked through the clock-gate
  wrapper (the platform's integrated clock gate), so no enable multiplexer is built for them.
- SECDED on every 64 data bits and every tag with in-place correction; poison kept per 64-bit
  word (a mark that no further single-bit upset turns into a correctable word), carried to
  memory and back on the manager ports' user signals; reads answer SLVERR on the beats that
  overlap a poisoned word until the line is invalidated or replaced by a full-line write (any
  other write leaves the word poisoned, on the hit path and at an MSHR install alike); a clean
  of a line is answered only after its write-back in flight is acknowledged, and every
  maintenance command with line requests ends with a barrier; a patrol scrubber; error records in the style of a RAS error record
  (queue of four, overflow, corrected-error counters with a threshold interrupt); error
  injection by register.
- Stream prefetcher: training on the first miss, start depth from the observed gap, adaptive
  per-stream depth under a global line budget, ascending, descending and strided streams,
  exact per-bank credits, re-issue of dropped prefetches, a page and scratchpad-window rule.
- Maintenance engine: clean, invalidate, clean-and-invalidate by address range (a range larger
  than the cache is walked by set and way with a range filter in the banks), set and way, way
  mask, partition or the whole cache, a SYNC barrier, per-command completion status, a
  four-command queue and a completion interrupt; the scratchpad split is drained by hardware.
- Memory-side managers with downstream ID allocation, write-backs ordered before refills of the
  same line (a refill that waits does not hold other refills), downstream AxQOS/AxPROT,
  downstream errors mapped to the requester's response.
- APB4 register block in its own clock domain, described once in SystemRDL
  (`rtl/regs/axl_l2c_regs.rdl`); the C header in `sw/`, the register tables of
  `doc/registers.rst` and an IP-XACT export are generated from it with PeakRDL; eight 48-bit
  performance counters with event, port and partition filters and per-partition occupancy; a
  small driver (32-bit register accesses only) and an error-handling example in `sw/`, both run
  inside the top-level testbench by the test `sw_driver`; register map version 1.0 (register
  `VERSION`).
- Integration kit (`doc/integration.rst`): parameters and cross rules, interface attributes, a
  signal table checked against the top level, clocks and resets, an SDC template
  (`syn/integration.sdc`), the SRAM macro list per configuration (`make macros`) and an IP-XACT
  component of the top level (`rtl/top/axl_l2c.xml`, bus interfaces, ports, file sets and the
  register map); a scan test-mode input `test_mode_i` that turns every clock gate on and
  bypasses both reset synchronizers; top-level parameter checks whose named message is the first
  and only one for an illegal parameter set (the units are then built with a legal stand-in).

- In development, not part of either configuration: a list prefetcher unit (`rtl/lpf/`,
  specified in `doc/lpf.rst`) that records a port's read misses into a list in memory and
  replays it as prefetches; it is checked by its unit bench only (`dv/unit/lpf/`) and is not
  yet connected to the crossbar, the banks or the register block.

What is not built, what misses its target and which weaknesses are known is listed in
`doc/known_issues.rst`.

## Configurations

| Parameter | Gateway | Controller | Smoke (test point) |
|---|---|---|---|
| Capacity | 1 MiB | 16 KiB | 64 KiB |
| Banks x ways | 4 x 16 | 1 x 4 | 2 x 8 |
| Subordinate ports x width | 4 x 128 | 2 x 64 | 3 x 64 |
| Manager ports x width | 2 x 128 | 1 x 64 | 1 x 128 |
| MSHRs / write-back entries per bank | 16 / 8 | 4 / 2 | 8 / 4 |
| Prefetch streams / line budget | 16 / 64 | 2 / 8 | 4 / 16 |
| Partitions | 8 | 2 | 4 |

Line size is 64 bytes. The parameter sets are in `cfg.mk`: the smoke point is in `CONFIGS` with
the two shipped configurations, so `make lint`, `make elab` and `make test` cover all three; the
test-only points `spm2k` and `bank1m` (`TEST_CONFIGS`) are built by `make test` alone.
`doc/integration.rst` gives the parameters, clocks, resets and ports for integration.

## Measured results

This is a pre-release version: a release also passes `make pnr` (the Controller layout, unit by
unit), which this version does not yet (below; `doc/known_issues.rst`).

Gateway, seed 1, from the performance tests of `make test` (`dv/tests/axl_test_perf_*.svh`; each
prints one `PERF` line in its log under `build/test/gateway/`) in a clean-clone `.ci/run` of
commit `5180854` (the RTL and tests of this version; an 8-core, 23 GB machine with nothing else
running but a low-priority unit-bench build in its first 4 minutes; the figures equal those of commit `817d8dd`).
Targets: the specification's, except those marked (project), which `doc/test_plan.rst`,
"Performance tests", gives with their reasons.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Read-hit latency, unloaded, AR handshake to first R beat | at most 9 cycles | 7 cycles (8 to the first R handshake) | `perf_hit_latency` |
| Hit bandwidth, random line reads from four ports to resident data | at least 3.4 of 4 beats per cycle | 3.995 | `perf_hit_bw` |
| Miss bandwidth, random read misses, 100-cycle memory, per manager port (1,200 lines, first to last R beat) | at least 0.9 beats per cycle | 0.981 | `perf_miss_bw` |
| Miss bandwidth in steady state: every port offers a read of a new random line in every cycle while it has fewer than 32 outstanding, R beats per cycle of each manager port over 2,500 cycles | at least 0.9 beats per cycle | seeds 35, 87, 90, 111, 118: 0.937, 0.963, 0.948, 0.958, 0.918; seeds 1 to 120 (`dv/scripts/run_test.sh` on a Gateway build of this version made with `make BUILD=<b> COVERAGE=0`): 0.918 at worst | `perf_miss_bw_steady` |
| 64 AtomicLoad-adds to one address, after the first | one per 4 cycles | one per 2.000 cycles | `perf_atomic` |
| Prefetch: demand reads resident after each stream's first four lines, eight streams of 64 lines at one line per 32 cycles, each from a random line of its 4 KiB page (so most cross a page), classified by the banks' own state | at least 90% | 92.5% | `perf_prefetch` |
| Prefetch across a page: the same eight streams, each from a random line other than its page's first, a read a hit when its line was resident at its AR (its refill had ended at the DRAM model before the AR) | at least 90% | seeds 1, 2, 3: 93.5%, 93.1%, 93.1%; seeds 4 to 8 (in no list; `dv/scripts/run_test.sh` on a Gateway build of commit `ce29d01`, before the crossbar's shared header buffers, made with `make BUILD=<b>`): 92.1% to 94.2% | `perf_prefetch_cross` |
| Hits of ports 1-3 while port 0 issues atomic misses, stores behind misses and more misses than MSHRs, relative to port 0 idle | at least 95% (project) | 100.1% | `perf_hit_under_miss` |
| Unloaded read miss, AR handshake to first R handshake | at most memory latency + 16 = 116 cycles (project) | 115 cycles | `perf_miss_latency` |
| Miss bandwidth with every victim dirty, per manager port | at least 0.9 beats per cycle (project) | 0.915 (0.958 with the crossbar's earlier two-entry queues; seeds 2 and 3 give 0.940 and 0.976 against 0.930 and 0.968 before) | `perf_miss_bw_dirty` |

`perf_maint` prints maintenance walk times (a whole-cache clean with every line dirty: 32,898
cycles on Gateway, the manager ports' write-back rate being 32,768). `pf_table` prints the
prefetch figures over stream counts, rates, lengths, placement, direction and stride on all three
configurations (`doc/pf.rst`, `doc/known_issues.rst`).

`make synth SYNTH_TOPS=controller` (whole top level, ASAP7, stock OpenROAD flow synthesis and
OpenSTA, before layout: setup at the slow corner, hold at the fast corner, with the port
constraints of `syn/constraints.sdc`; `doc/synthesis.rst`, "Results of this version,
Controller"), run on the RTL of commit `fb0e79e` (725 s of synthesis on an 8-core, 23 GB
machine beside four layouts). The RTL of this version differs from it in
`rtl/pf/axl_pf_pkg.sv`, where the width `ReissueW` is written as `$clog2(MaxReissue + 1)`, the
same width 2, which changes no logic, and in the crossbar's `rtl/xbar/axl_xbar.sv` and
`rtl/xbar/axl_xbar_voq.sv` (the shared header buffers), which Controller, with one bank, does
not build: eqy proved the crossbar of Controller at this version's RTL equivalent to that of
commit `148cdd4`, the crossbar as synthesized and laid out, in all 359 partitions (a one-off
proof, not part of `make formal`). The targets are the project's, with their reasons in
`doc/synthesis.rst`, "Sign-off targets" (the specification's own sign-off is `make pnr`,
below): The targets are the project's, with their reasons in `doc/synthesis.rst`,
"Sign-off targets" (the specification's own sign-off is `make pnr`, below):

| Figure (Controller) | Target | Measured |
|---|---|---|
| Cells, whole top | at most 60,000 | 189,662 (missed; 32,139 flops, 108 macros) |
| Cells per unit instance | at most 40,000 | bank 66,344, port front ends 43,764 and 44,097 (missed); register block 9,834, prefetcher 8,488, crossbar 8,015, maintenance engine 3,969, memory-side manager 3,356 |
| Standard-cell and macro area | | 27,161 um2 and 18,344 um2 |
| Setup slack, worst (register to register) | at least +200 ps | +136.2 ps (met at 0 ps, the +200 ps target missed: the S3 tag word into the bank's wait table, 30 logic cells) |
| Setup slack, macro read and write paths | at least +200 ps | +168.7 ps read (missed), +502.0 ps write |
| Hold slack at the fast corner | | -9.0 ps before layout (`s_axi_arid_i` straight into the AR queue macro's `wdata_in` under the 32 ps minimum input delay); register to register -2.3 ps (macro address registers into the macros' 50 ps hold) |

The worst path of this pre-layout timing moves with the mapping of a few high-fanout nets:
earlier runs on the same bank RTL gave -274.9 ps (commit `0859549`) and -922.1 ps (commit
`79c4fad`), both on the MSHR file's refill byte enables (`doc/synthesis.rst`). The Gateway whole
top was not synthesized on this RTL (the first attempt, on earlier RTL, gave 1,818,832 cells
against the 400,000 of `doc/synthesis.rst`, "Sign-off targets").

`make pnr` (layout of each Controller unit under 40,000 cells, stock OpenROAD flow, ASAP7,
`doc/synthesis.rst`, "Results of the layout": routed, DRC-checked, timed at both corners with
the present constraints) and `make gatesim` (the Controller netlist of the `make synth` run
above; "Gate level"), all on the RTL of this version:

| Target | Unit | State |
|---|---|---|
| `make pnr PNR_UNITS=maint` | `maint` | passed: 4,198 cells, 579 um2, 13.1% utilisation; setup WNS +210.8 ps at WC, +406.2 ps at BC; hold WNS +31.1 ps at WC, +29.5 ps at BC; 0 DRC violations, 0 unrouted nets; 4,654 s |
| `make pnr PNR_UNITS=mem_mgr` | `mem_mgr` | passed: 6,938 cells, 13 macros, 2,320 um2, 23.9%; setup +217.7 ps at WC, +605.8 ps at BC; hold +33.6 ps at WC, +11.6 ps at BC; 0 DRC, 0 unrouted; 7,964 s (past the 7,200 s `PNR_TIMEOUT`, lifted during detailed routing; the final GDS merge run again after the register-file macro was allowed an empty cell) |
| `make pnr PNR_UNITS=pf` | `pf` | passed: 7,948 cells, 1,073 um2, 17.2%; setup +172.2 ps at WC (under the +200 ps goal of `doc/synthesis.rst`), +379.6 ps at BC; hold +24.6 ps at WC, +23.3 ps at BC; 0 DRC, 0 unrouted; 3,713 s |
| `make pnr PNR_UNITS=xbar` | `xbar` | not finished: with no hold margin (the unit has no macro) clock-tree synthesis repaired hold (914 endpoints, worst -45.7 ps, 1,512 buffers) and global routing passed (the flow's slack +80.9 ps); detailed routing was killed by the kernel for memory once and was still in its first pass when the session's runs ended |
| `make pnr PNR_UNITS=regs` | `regs` | not finished: through global routing; detailed routing stopped in its third pass, past the 7,200 s `PNR_TIMEOUT` (2,744 violations after the first pass, 324 after the second; a congested 40% core) |
| `make pnr` | bank, port front ends | not run: over 40,000 cells |
| `make gatesim-xreset` | Controller top | passed: 18 control outputs known in each of 2,000 cycles after reset (Icarus, 273 s) |
| `make gatesim-xreset-bug` | Controller top | the reset check failed as it must on a copy of that netlist with port 0's B valid flop unreset (`s_axi_bvalid_o[0]` unknown in all 2,000 cycles; `doc/test_bugs.rst`) |
| `make gatesim-test` | Controller top | not run on this RTL (the Verilator step of an earlier 220,278-cell netlist took 86 minutes) |

Known misses (`doc/known_issues.rst`, which gives each with its reason):

| Figure | Target | State |
|---|---|---|
| CI time, `.ci/run` from a clean clone | 30 minutes on 8 cores, 100 minutes on 2 cores (`doc/test_plan.rst`, "CI time") | 2,810 s (46.8 minutes) on 8 cores, all seven steps passed (commit `5180854`; `make test` 2,792 s, `make mutants` 2,451 s, `make test-bugs` 2,341 s, side by side; a unit-bench build ran beside it at low priority for its first 4 minutes), missed; 2,839 s for the run of commit `e405f74`, whose `make coverage` failed on Gateway's crossbar branches (89.5%, listed since); 2 cores not measured, missed by the CPU seconds (21,223 s) |
| Coverage (`make coverage`), Gateway and Controller | the specification's 90% of lines and of branches, per unit | `repl` lines 85.7% on both; `pkg` branches 50.0% on both; `xbar` branches 89.5% on Gateway and 86.4% on Controller ("Coverage below target") |
| Cover points of the test plan | the specification's: every cover point hit | the bins of FIXED burst lengths and sizes and of WRAP lengths above 16 (three patterns) not hit ("Cover points not hit") |
| `make pnr` | the specification's: the Controller layout, unit by unit, routed, DRC-clean, no negative setup or hold slack at either corner | not passed: bank and port front ends not laid out (over 40,000 cells); `xbar` and `regs` not finished in detailed routing (table above) |
| `make synth`, Gateway whole top | the specification's: synthesized and timed | not run to a result on this RTL ("Gateway whole top, `make synth`") |
| `make gatesim-test` | the specification's: the synthesized netlist passes one top-level test | not run on this RTL |

Coverage (`make coverage`),
formal proofs (`make formal`: FIFO, spill register, arbiters including the crossbar's QoS
arbiter at reduced sizes), mutants (`make mutants`, `dv/mutants/mutants.tsv`) and the deliberate test bugs
(`make test-bugs`) run in `.ci/run`; their figures are in `doc/coverage.rst`, `doc/formal.rst`
and `doc/test_plan.rst`.

## Build and test

The tools of the CI targets are Verilator 5.052 (with its `verilator_coverage`, which `make
coverage` uses), slang, Yosys with `read_slang`, SymbiYosys with `yosys-abc` (`make formal`), eqy
(the equivalence row of `make mutants`, `m26` of `dv/mutants/mutants.tsv`), Verible, GNU make,
gcc, clang-14 (the register-access check of `sw/`), perl (`make coverage`, `make formal`, `make
mutants`, `make mutants-draw`), ccache and Python 3 with venv (the register-map check installs the
pinned PeakRDL packages of `rtl/regs/requirements.txt` from PyPI into a venv under the build
folder, so PyPI or a mirror must be reachable). `make tools` checks Verilator, slang, Yosys with
`read_slang`, Verible, gcc, clang-14 and Python 3 with venv, and reports SymbiYosys, eqy and
ccache as optional, each with its version and where to get it; `make formal` and `make coverage`
check their own tools when they start (`yosys-abc`, `perl`, `verilator_coverage`), and `.ci/run`
installs perl from Debian. The targets outside CI need more: `make synth`, `make synth-units`,
`make pnr` and the netlist of `make gatesim` run the OpenROAD flow scripts with the ASAP7
platform, found through `$FLOW_HOME` (the flow's `Makefile` and `platforms/asap7`), with `yosys`,
`openroad` and OpenSTA's `sta` on the path; every `make gatesim` target reads the platform's
standard-cell models under `$FLOW_HOME`, `make gatesim-xreset` and `make gatesim-xreset-bug` run
Icarus Verilog (`iverilog`, `vvp`) and `make gatesim-test` Verilator; `make pnr` and `make
gatesim-xreset-bug` also run Python 3 scripts (`syn/pnr/report.py`, `dv/gl/xreset_bug.py`). `make
tools` does not check these. From the repository root, either

    bash .ci/run

which checks the tools, installs missing Debian packages (ccache among them), runs the targets
below side by side as one `make ci` (one job server for every step; coverage after test) and
prints each step's output, time and CPU seconds as it ends, then a table of the steps and the
total (CI time: `doc/test_plan.rst`, "CI time"), or

    make ci

or the targets themselves:

    make lint test elab coverage formal mutants test-bugs

One configuration, one test: the testbench of a configuration is built once and each test is a
result file named `<cfg>/<test>.<seed>` after a line of `dv/tests/tests_<cfg>.list`, e.g. the
driver test on Controller (its log is `build/test/controller/sw_driver.1.log`):

    make JOBS=4 build/test/controller/sw_driver.1.res

and every test of one configuration:

    make JOBS=4 $(sed -e 's/#.*//' dv/tests/tests_controller.list | awk 'NF >= 2 {print "build/test/controller/" $1 "." $2 ".res"}')

- `make lint`: Verilator `-Wall` and slang `-Weverything` on each configuration of the top level
  (`gateway`, `controller`, `smoke`) and, each as its own top, on every common cell and, with
  Gateway parameters, on the port front end, crossbar, bank, prefetcher, maintenance engine,
  memory-side manager, register block and list prefetcher (`LINT_UNITS` of the `Makefile`),
  Verible format and syntax check of the SystemVerilog, the C sources in `sw/`
  (gcc, and clang-14 for RV32 and Cortex-M0: every register access one aligned 32-bit load or
  store), the signal table of `doc/integration.rst` against the top level's ports, and the check
  that the generated register files and the IP-XACT component `rtl/top/axl_l2c.xml` match
  their sources.
- `make test`: the parameter checks (legal configurations elaborate, illegal ones fail with the
  parameter's message), the unit tests (`dv/unit/unit_tests.list`) and the top-level tests of
  each configuration (`dv/tests/tests_<cfg>.list`, also for the test-only configurations
  `TEST_CONFIGS` of `cfg.mk`, which lint and elab leave out); it prints one line per test and
  `N passed, N failed`. Tests listed in `dv/tests/known_failures.list` run and are reported, not counted.
- `make elab`: Yosys (`read_slang`) elaboration with checks for latches, combinational loops,
  undriven and multiply driven nets, plus slang's checks for the same faults; the whole-top
  Yosys runs read the RAMs through their ASAP7 macro wrappers (each RAM model is elaborated as a
  unit of its own), slang reads every RAM model at every shape.
- `make coverage`: the coverage data of `make test`'s own runs (the test builds carry coverage)
  per unit and configuration, failing below 90% of lines or branches on Gateway or Controller
  and on a cover point never hit that `doc/known_issues.rst` does not list (`doc/coverage.rst`).
- `make macros`: the ASAP7 SRAM macros of each configuration, counted in its elaborated design
  (`doc/integration.rst`, "SRAM macros").
- `make formal`, `make mutants` (the table `dv/mutants/mutants.tsv`, drawn by
  `make mutants-draw`; `doc/test_plan.rst`), `make test-bugs`: proofs, mutants and deliberate
  test bugs, in `.ci/run`; `make synth` (whole top level, Controller then Gateway) and
  `make synth-units` (per unit): synthesis and static timing, outside it.

Outputs go to `build/` (`make BUILD=dir ...` to change it). `make help` lists the targets.

## Layout

`rtl/` (one folder per unit, `rtl/pkg` shared definitions, `rtl/common` cells, `rtl/axl.f` the
whole design), `dv/` (agents, reference model, environment, checkers, tests, unit tests, formal),
`doc/` (specification, reStructuredText), `syn/`, `lint/`, `sw/`.
