Synthesis and static timing
===========================

This document describes the synthesis and static-timing flows on ASAP7, what they run, what
they do not run, and their figures: ``make synth`` synthesizes the whole top level ``axl_l2c``
of Controller and Gateway with the hierarchy kept (section "Whole top level"), ``make
synth-units`` each unit of Gateway on its own (sections "Units and configuration" to "Risks for
layout"). Each figure names the RTL it was measured on; the per-unit figures predate the
current RTL of every unit. The clocks are those of the specification: the cache clock ``clk_i``
at 500 MHz (2 ns) and the APB clock ``pclk_i`` at 100 MHz (10 ns). The port constraints are
those of section "Constraints" (complementary budgets between units, minimum delays for hold);
the figures of ``make synth`` and ``make synth-units`` below were measured with the earlier
constraints, one delay of 20% of the period at every port for both setup and hold, and have not
been run again with the present ones; the layout figures of this release (section "Results of
the layout") were.

.. contents::
   :local:

What runs and what does not
---------------------------

Run, for the whole top level of Controller and Gateway (``make synth``) and per unit of the
Gateway configuration (``make synth-units``):

- the synthesis step of the stock OpenROAD flow on ASAP7 (Yosys with the slang front end,
  mapping with ABC against the RVT slow-corner libraries at a 2 ns target);
- OpenSTA on the synthesized netlist: setup at the slow corner (``WC``, RVT SS libraries) and
  hold at the fast corner (``BC``, RVT FF libraries), with the constraints of
  ``syn/constraints.sdc``.

Not run:

- floorplan, placement, clock-tree synthesis, routing: the figures below have ideal clocks, no
  clock skew and no wire delay, and the netlist has no buffer tree on the resets and none of the
  resizing and buffering that the layout flow's timing repair adds;
- per unit: any configuration other than Gateway (the whole top level covers Controller);
- recovery and removal checks of the asynchronous resets (the reset nets are unbuffered before
  placement; the flow's reset trees are built in layout);
- layout of the units past 40,000 cells (bank, port front end) and of Gateway; the layout of the
  Controller units that fit and the gate-level checks of the Controller netlist are sections
  "Layout" and "Gate level" (``make pnr``, ``make gatesim``).

The hold figures are pre-layout with ideal clocks: they say that no flop-to-flop or
flop-to-macro path is shorter than its hold time without clock skew, and nothing about the
routed design. The setup figures are the ones that say whether a unit's logic fits its cycle.

Sign-off targets
----------------

The specification's sign-off: ``make pnr`` lays out the smallest shipped configuration
(Controller) whole or, past 40,000 cells, unit by unit, to every net routed, no router DRC
violation and no negative setup or hold slack at the slow and fast corners, at the stated clocks
and with delays on all ports; the main configuration (Gateway) is synthesized and timed (``make
synth``). The specification states no cell count, area ratio or slack margin before layout; the
project's targets below add them. The figures of this document are compared against this table
where they name a target; a target is not changed after a result.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Target
     - Value
     - Reason
   * - Cells per unit instance, Controller (``make synth``, per-unit table)
     - at most 40,000
     - The specification's layout rule: past 40,000 cells the layout goes unit by unit, so each
       unit is laid out alone and must itself fit one layout run (``make pnr`` takes only the
       units under it, section "Layout").
   * - Cells of the whole top, Controller (``make synth``)
     - at most 60,000
     - So that the smallest part can be laid out whole: a routed block of about 60,000 cells
       takes about 18 GB in the flow's detailed router, the most that one layout run can use on a
       24 GiB machine; past it the layout goes unit by unit.
   * - Cells of the whole top, Gateway (``make synth``)
     - at most 400,000
     - A bound on the main configuration's logic, set with the Controller bound: four banks,
       four ports and two manager ports against one bank, two ports and one manager port, at most
       about seven times Controller's cells.
   * - Standard-cell area of the whole top, Gateway
     - at most a third of the macro area
     - A cache's area is its arrays: logic above a third of the macro area means storage left
       in flops or control repeated per entry, which the coding standard's rule of RAMs behind
       the technology wrappers is meant to avoid.
   * - Setup slack at ``WC`` before layout, every register-to-register and macro path
     - at least +200 ps
     - 10% of the 2 ns period of ``clk_i`` kept for what synthesis before layout does not see:
       wire delay, clock skew and the buffering and resizing of high-fanout nets, so that the
       layout's own sign-off (no negative slack) can be met without relaxing the clock. The
       same +200 ps is the setup goal of the routed units (``make pnr``), marked in its table.
   * - Hold slack at ``BC``
     - no negative slack after layout
     - The specification's; before layout, with ideal clocks and no hold repair, the figure is
       reported and has no target.

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``syn/constraints.sdc``
     - clocks, port delays, loads, four path exceptions and a case analysis (section
       "Constraints"); shared by every unit
       and by the top level
   * - ``syn/flow.mk``
     - flow settings shared by every unit: platform, file lists, front end, corners, macros
   * - ``syn/units/<unit>.mk``
     - one flow configuration per unit: its synthesis top in ``syn/wrap/``, its file list, the
       index parameter of a unit that has one
   * - ``syn/top/<cfg>.mk``
     - one flow configuration per shipped configuration of the whole top level ``axl_l2c``
       (no wrapper: its parameters are integers), hierarchy kept
   * - ``syn/wrap/axl_syn_<unit>.sv``
     - synthesis top of each unit: the configuration as integer parameters (the flow passes
       top-level parameters as integers), built with ``axl_pkg::cfg_build``; every port of the
       unit passed through (``make lint-wrap``, part of ``make lint``, lints each wrapper with
       its unit and fails on a unit port left unconnected); no logic
   * - ``syn/sta.tcl``
     - the OpenSTA reports of one netlist at one corner
   * - ``syn/synth_unit.sh``
     - runs the flow and OpenSTA for each flow configuration named (``-d syn/top`` for the
       whole top level), writes the reports and the tables
   * - ``syn/elab.ys``
     - the structural checks of ``make elab`` (not part of this flow)

Whole top level
---------------

``make synth`` runs ``syn/synth_unit.sh -d syn/top`` on ``syn/top/controller.mk``, then
``syn/top/gateway.mk`` (``SYNTH_TOPS``), one at a time, into ``$(BUILD)/synth/top/<cfg>/``:
the stock flow's synthesis of ``axl_l2c`` with the integers of the configuration's ``cfg.mk``
line, the settings of ``syn/flow.mk`` and ``syn/constraints.sdc``, then OpenSTA at ``WC``
(setup) and ``BC`` (hold). ``SYNTH_TIMEOUT`` (default 21,600 s here) and ``STA_TIMEOUT``
(7,200 s) bound the steps. ``SYNTH_HIERARCHICAL = 1`` keeps every module whose own logic is
above the platform's ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2 equivalents); smaller modules,
among them the units' own top modules (``axl_port_fe``, ``axl_mem_mgr``), are flattened into
their parent. The script then sums the flow's own statistics (``synth_stat.txt``, one
section per kept module with its own cells, slow-corner Liberty areas; ``local_figures.txt``)
per unit and writes ``units.txt``: one row per unit, a unit being a module's instance path up
to its first ``u_*`` component (``gen_port[0].u_fe``, ``gen_bank[0].u_bank``, ``u_xbar``,
...). The Controller figures below were first counted with Yosys ``stat -hierarchy`` on the
netlist; the sums of ``synth_stat.txt`` give the same table and need no second read of the
netlist, which for Gateway did not fit in the machine's free memory beside its timing run.
The row ``(top level)`` is what the top module holds itself: the flattened logic of the small
modules and the glue. The timing columns group the 50,000 worst endpoints (one path
each, ``sta_setup_units.txt`` and ``sta_hold_units.txt``) in the same way; a unit without an
endpoint among them shows ``>`` and the slack of the last one. Two named paths cover the
macros: ``macro_rd`` from the macros' clock pins (their read data) to any endpoint, and
``macro_wr`` from any register into the macros' input pins.

Results of this version, Controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make BUILD=<dir> synth SYNTH_TOPS=controller NUM_CORES=2`` (``syn/synth_unit.sh -d syn/top``)
on the RTL of commit ``fb0e79e`` with the present constraints (section "Constraints"), on an
8-core, 23 GB machine beside four layouts (725 s of synthesis; the RTL of this version differs
from it only as "Results of the layout" below says, in no logic that Controller builds): 189,662 cells (32,139 flops, 108
macros), 27,161 um2 of standard cells and 18,344 um2 of macros. Setup at ``WC``: met, worst
+136.2 ps, no failing endpoint, register to register, from the S3 tag word
``gen_bank[0].u_bank/u_tag/s3_word_q[109]`` into the wait table's ``u_wait/ready_q[2]`` (30
logic cells of 40); the next endpoints are of the same start (+144.1 to +155.8 ps, into the wait
table and the request window's issue pointer ``u_front/iss_q``) and the front ends' AR inputs
under the 400 ps input delay (+153.7 ps into ``u_rob/pred_valid_q``, +153.8 ps into an
exclusive reservation's clock gate); macro read paths +168.7 ps (a data macro's ``rd_out`` into
``u_wait/ready_q[0]``), macro write paths +502.0 ps. Hold at ``BC`` before layout: -9.0 ps (the
input ``s_axi_arid_i[5]`` straight into the AR queue macro's ``wdata_in`` under the 32 ps
minimum input delay), register to register -2.3 ps (the data macros' per-column address
registers into ``addr_in``, the macro's 50 ps hold); 1,990 failing hold endpoints, TNS
-3,582.3 ps, all in the bank and the front ends (every other unit at least +18.1 ps). The target
exits 0.

.. list-table::
   :header-rows: 1
   :widths: 20 9 8 5 9 9 9 9 7 8

   * - Unit
     - Cells
     - Flops
     - Macros
     - Std-cell area (um2)
     - Macro area (um2)
     - WNS setup (ps)
     - TNS setup (ps)
     - Failing endpoints
     - WNS hold, BC (ps)
   * - (top level)
     - 1,795
     - 428
     - 0
     - 276
     - 0
     - +582.0
     - 0.0
     - 0
     - +11.9
   * - ``gen_bank[0].u_bank``
     - 66,344
     - 10,475
     - 67
     - 9,421
     - 14,965
     - +136.2
     - 0.0
     - 0
     - -2.3
   * - ``gen_mem[0].u_mem_mgr``
     - 3,356
     - 837
     - 13
     - 560
     - 1,071
     - +1,064.2
     - 0.0
     - 0
     - +18.1
   * - ``gen_port[0].u_fe``
     - 43,764
     - 7,296
     - 14
     - 6,220
     - 1,154
     - +153.8
     - 0.0
     - 0
     - -9.0
   * - ``gen_port[1].u_fe``
     - 44,097
     - 7,296
     - 14
     - 6,205
     - 1,154
     - +153.7
     - 0.0
     - 0
     - -9.0
   * - ``u_maint``
     - 3,969
     - 689
     - 0
     - 541
     - 0
     - +1,239.4
     - 0.0
     - 0
     - +37.2
   * - ``u_pf``
     - 8,488
     - 910
     - 0
     - 1,055
     - 0
     - +642.9
     - 0.0
     - 0
     - +33.9
   * - ``u_regs``
     - 9,834
     - 1,438
     - 0
     - 1,308
     - 0
     - +609.4
     - 0.0
     - 0
     - +30.8
   * - ``u_xbar``
     - 8,015
     - 2,770
     - 0
     - 1,576
     - 0
     - +1,265.8
     - 0.0
     - 0
     - +36.7
   * - total
     - 189,662
     - 32,139
     - 108
     - 27,161
     - 18,344
     - +136.2
     - 0.0
     - 0
     - -9.0

Against the sign-off targets (section "Sign-off targets"): 189,662 cells against at most 60,000
(missed, 3.2 times); every unit instance at most 40,000 cells: the bank (66,344) and both front
ends (43,764 and 44,097) are over, the others meet it; setup slack at least +200 ps on every
register-to-register and macro path: missed (+136.2 ps register to register, +168.7 ps macro
read); hold: not met before layout (-9.0 ps), left to the layout's hold repair.

``make gatesim-xreset GL_NETLIST=<that run's 1_2_yosys.v>`` and ``make gatesim-xreset-bug`` on
this netlist: section "Gate level" and the README give the result.

The worst path moves between runs of nearly the same RTL. Synthesis maps without buffering or
resizing (the layout flow's repair does that), and a net of high fanout left on a small driver
decides the worst slack: on the RTL of commit ``0859549`` the run gave -274.9 ps (52 endpoints,
from the memory-side manager's fill beat register into ``u_mshr/bbyp_valid_q``), on commit
``79c4fad`` -922.1 ps (472 endpoints: the refill beat's byte enable ``u_mshr/beat_be``, one
``INVx1`` with 72 loads, 2,090 ps on that net alone, into ``u_mshr/ppoison_q``), and on commit
``036b452`` -913.2 ps on the same kind of net; the bank's RTL is the same in the first three of
these runs (the prefetcher, the front end and the top level changed between them). The figures
above are therefore those of one mapping; the bank's refill byte enables are a known fanout
(``known_issues.rst``, "Timing").

Results of this version, Gateway
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Not measured on this release's RTL. The first run of ``make synth SYNTH_TOPS=gateway`` on a
merge of this release's branches was still in Yosys's FSM passes (``FSM_OPT``, by its log) more
than half an hour after entering them, where the earlier RTL's whole synthesis had taken 43
minutes, and was stopped. Yosys's ``fsm_detect`` (with the flow's defines) found the prefetcher's
stage action register, the maintenance engine's and the APB block's states and the write
assembler's burst mode as state machines; they now carry ``(* fsm_encoding = "none" *)``, after
which it finds none. A second run, with the first of these attributes only, was stopped after a
few minutes to add the others; a third run, on the final RTL, had not finished synthesis when
this document was
written. The figures of the earlier RTL are below ("Results, Gateway (earlier RTL)"); the
per-unit runs in the units' documents (``bank.rst``, ``fe.rst``, ``xbar.rst``,
``mem_mgr.rst``) are of each unit alone, on RTL of this release before its last changes, and
are not a whole-top figure.

Module count of the hierarchical read (Gateway)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``SYNTH_HIERARCHICAL = 1`` the flow reads the design with ``read_slang --keep-hierarchy``,
which makes every instance its own module, also of a cell without parameters (the flow's
``OPENROAD_CLKGATE``), and then runs ``synth -run :fine`` over all of them; a run on the RTL of
commit ``f3917f2`` stayed in that pre-pass for over 75 minutes. The count was taken by reading
the Gateway top as the flow does (``read_slang -D SYNTHESIS -D AXL_ASAP7 -D OPENROAD_CLKGATE
--keep-hierarchy --compat=vcs --ignore-assertions`` with the Gateway integers of ``cfg.mk``, the
macros black-boxed, the flow's ``cells_clkgate_R.v`` and an empty ICG cell), then ``hierarchy``
and ``ls`` (a command run by hand, not a make target):

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - RTL
     - Modules
     - ``axl_cg_reg``
     - ``axl_clk_gate``
     - ``OPENROAD_CLKGATE``
   * - ``f3917f2`` (before)
     - 17,043
     - 5,474
     - 5,444
     - 5,444
   * - MSHR line buffer in RAM (this branch)
     - 4,803
     - 1,394
     - 1,356
     - 1,356

What fixed it: the MSHR line buffer had one clock-gated group per byte (16 entries x 64 bytes
x 4 banks = 4,096 groups, each three modules deep: ``axl_cg_reg``, ``axl_clk_gate``,
``OPENROAD_CLKGATE``); it is now two RAMs per bank with byte write enables (``bank.rst``, MSHR
"Storage"). The clock gates left are one per register group: an MSHR target slot (320), a
reorder-buffer slot's attributes and response record (128 each), the crossbar's queue entries,
the write-back records, the MSHR entries' fields and the like.

Whole-top runs on this RTL (not finished when this was written): ``make synth`` (Controller,
then Gateway) and ``make synth SYNTH_TOPS=gateway``, both ``NUM_CORES=2``, started at 23:27 and
23:38 UTC on a copy of the tree of commit ``79e63af`` (before two changes of formatting and one
named wire in ``axl_bank``, no logic), on a machine shared with other builds (load average
about 50 on 8 cores). The Gateway run was through its slang read by 00:09 and through the
pre-pass's FSM passes (``3.7 FSM``, ``FSM_OPT`` included, where the run on ``f3917f2`` stayed
for over 75 minutes) by 00:24, and had finished the whole pre-pass (``synth -run :fine``) and
the flow's ``keep_hierarchy`` step by 01:01, when it was in the second ``synth`` pass; the
Controller run was in ABC (technology mapping) at 01:01. Neither had produced a cell count,
timing or table then, so this RTL has no synthesis figure: the Controller figures above are of
``48ff4be``.

Results, Controller (earlier RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/synth_unit.sh -d syn/top -o build/synth/top -j 1 controller`` (the command of ``make
synth`` with ``BUILD=build/synth/..``; ``NUM_CORES=2``), 2026-12-19, on the RTL of commit
``8e7a796``. The run read that RTL but for one declaration in ``axl_ram_2p`` (the flop array's
scope, moved after the run started; no logic); commit ``d987ee8`` changes the reorder buffer's
text only (an explicit cast, no logic). The bank, the memory side and every unit other than the
front end's line storage are those before the early restart, write-back record and tag-word
changes of the same day.
Its first timing step stopped on the SDC's ``-datapath_only``; the timing and the tables were
run again on the same netlist with ``-k``.
Yosys 0.69: 16 min 39 s, 0.83 GB peak; OpenSTA: about 11 min for setup and 2 min for hold on
a shared machine, 1.8 GB.

.. list-table::
   :header-rows: 1
   :widths: 17 9 8 5 9 9 9 9 7 8

   * - Unit
     - Cells
     - Flops
     - Macros
     - Std-cell area (um2)
     - Macro area (um2)
     - WNS setup (ps)
     - TNS setup (ps)
     - Failing endpoints
     - WNS hold, BC (ps)
   * - ``gen_bank[0].u_bank``
     - 184,280
     - 32,064
     - 3
     - 25,735
     - 8,256
     - +259.9
     - 0
     - 0
     - +23.9
   * - ``gen_port[0].u_fe``
     - 67,530
     - 11,044
     - 12
     - 9,203
     - 989
     - -167.0
     - -899.5
     - 8
     - -1.3
   * - ``gen_port[1].u_fe``
     - 67,787
     - 11,044
     - 12
     - 9,215
     - 989
     - -308.1
     - -69,693.2
     - 1,986
     - -1.3
   * - ``u_xbar``
     - 40,123
     - 8,137
     - 0
     - 5,911
     - 0
     - +784.1
     - 0
     - 0
     - +36.8
   * - ``gen_mem[0].u_mem_mgr``
     - 18,996
     - 4,240
     - 0
     - 2,955
     - 0
     - +1,218.4
     - 0
     - 0
     - +39.6
   * - ``u_pf``
     - 12,259
     - 2,214
     - 0
     - 1,759
     - 0
     - +884.0
     - 0
     - 0
     - +35.3
   * - ``u_regs``
     - 9,664
     - 1,452
     - 0
     - 1,291
     - 0
     - +715.3
     - 0
     - 0
     - +30.8
   * - ``u_maint``
     - 4,058
     - 616
     - 0
     - 526
     - 0
     - above +1,239.8
     - 0
     - 0
     - +36.9
   * - (top level)
     - 4,885
     - 459
     - 0
     - 557
     - 0
     - +500.1
     - 0
     - 0
     - +2,062.5
   * - total ``axl_l2c``
     - 409,582
     - 71,270
     - 27
     - 57,153
     - 10,234
     - -308.1
     - -70,587.8
     - 1,994
     - -1.3

Macros: three ``fakeram7_256x256`` (the bank's data array) and 24 ``fakeregfile_32x46`` (the
two front ends' reorder buffer line storage, 12 each). Of the flops, 65,027 are ``DFFHQx4``
(the flow's flop mapping of every register without reset), 23,700 um2 of the 57,153.

Worst paths:

- setup, worst: ``s_axi_arsize_i[3]`` (port 1's ARSIZE, 400 ps input delay) through the AR queue
  and the read splitter's allocation into the reorder buffer's free-slot register
  ``gen_port[1].u_fe.u_rob/alloc_slot_o[4]``, 2,271 ps arrival, 31 logic cells of 43: the
  allocation fires on the splitter's decision in the same cycle, and the free-slot priority
  encoder looks at ``valid_d`` (this cycle's allocation included). Every one of the 1,994
  failing endpoints starts at a port's AR inputs and ends in the front end (the reorder buffer's
  allocation, ordering matrix and slot state, the write response table, the exclusive monitor).
- setup, register to register: ``gen_port[1].u_fe.u_rd_split/u_ar_queue/rd_ptr_q[1]`` to the
  same ``alloc_slot_o[4]``, -176.4 ps, 34 logic cells of 47. The path crosses three kept
  modules (AR queue, read splitter, reorder buffer), across whose boundaries the hierarchical
  run does not optimize: the flat run of the front end alone on the same RTL and configuration
  has +532.3 ps as its worst register path ("RAM mapping on the macros"). The hierarchical
  figures are thus pessimistic for paths that cross kept modules.
- setup, outside the front ends: the bank, +259.9 ps, from the S3 tag words
  (``u_tag/s3_word_q``) through the way compare into the exclusive reservation table
  (``u_excl/valid_q``).
- macros: read data, +518.7 ps, from the bank's data macros (``rd_out``) into the error record
  register ``errq_rec_q``; write, +939.4 ps, from ``s4_op_q`` into the data macros' ``wd_in``.
- hold: -1.3 ps on 1,024 endpoints, every bit of ``wdata_in`` of the reorder buffers' macros:
  the line comes from the crossbar's response register ``u_rsp_stage/out_data_o`` with no cell
  between (48.7 ps arrival at the fast corner against the macro's 50 ps hold). Every other hold
  endpoint has at least +23.9 ps.
- clock-domain crossings: 88 endpoints in the six expected groups, each at least +1,828 ps:
  ``u_sync_req.sync_q`` and ``u_sync_ack.sync_q`` of both handshake cells, and their
  ``dst_data_o`` registers.

Against the sign-off targets (section "Sign-off targets"): the Controller whole top is at 409,582
cells against at most 60,000 (missed, by 6.8 times); setup slack at least 200 ps at ``WC`` on
every register-to-register and macro path: the macro paths meet it (+518.7 ps), the register paths
do not (-176.4 ps in the front end; the other units' worst register paths are above +259 ps); hold
at ``BC``: not met before layout (-1.3 ps, above). The largest parts of the cell count are the
bank's four tag ways as two-port flop arrays (14,397 cells each), its request queue and response
queue (``u_front``, 17,939; ``u_rspq``, 16,898), its MSHR file (18,247) and write merge buffer
(11,721); per front end the reorder buffer's slot control (about 22,400), the AR queue (14,283)
and the write request queue (6,496); the crossbar's response stages (4,666 each).

Results, Gateway (earlier RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/synth_unit.sh -d syn/top -o build/synth/top -j 1 gateway`` with ``NUM_CORES=1``,
``SYNTH_TIMEOUT=21600``, ``STA_TIMEOUT=7200`` (the settings of ``make synth``), started
2026-12-19 10:21 on the RTL of commit ``8e7a796``. Synthesis finished: Yosys 42 min 42 s,
3.44 GB peak. The figures below are the per-unit sums of its ``synth_stat.txt`` (the method of
the script, run by hand on the finished statistics while the timing ran). Setup timing at ``WC``
finished (OpenSTA about 8 minutes, 7.2 GB): worst setup path -327.2 ps, ``s_axi_arlen_i[8]``
into ``gen_port[1].u_fe.u_rob/alloc_slot_o[0]``; worst register-to-register path -277.4 ps,
``gen_port[1].u_fe.u_rd_split/u_ar_queue/rd_ptr_q[2]`` to the same register (the path of the
Controller, above); TNS -351,995.3 ps over 13,298 failing endpoints; macro paths: read
+460.1 ps (a bank's ``fakeram7_2048x39`` ``rd_out`` into ``errq_rec_q``), write +328.2 ps
(``u_front/sweep_en_o`` into a data macro's ``addr_in``); the 88 crossing endpoints in the six
expected groups, at least +1,828 ps. Hold at ``BC``: -1.3 ps on 2,048 endpoints, TNS -2,656.5 ps,
every one a ``wdata_in`` pin of the four reorder buffers' macros (512 each), fed straight from
the crossbar's response registers, as on Controller; every other unit's worst hold slack is at
least +30.8 ps. After its hold run the run was stopped at 12 GB resident (the limit set for it
was 10 GiB), in the statistics step of the script version it was started with, a second Yosys
read of the 244 MB netlist for ``stat -hierarchy``; the script now sums the flow's own
statistics instead, so the run wrote no ``summary.txt`` or ``units.txt``. The columns below
are that sum and the grouping of ``sta_setup_units.txt``, run by hand with the functions of
the script; a unit shown ``above`` has no endpoint among the listed ones, all above that
slack.

.. list-table::
   :header-rows: 1
   :widths: 20 10 9 6 10 10 9 11 8

   * - Unit
     - Cells
     - Flops
     - Macros
     - Std-cell area (um2)
     - Macro area (um2)
     - WNS setup (ps)
     - TNS setup (ps)
     - Failing endpoints
   * - ``gen_bank[0].u_bank``
     - 267,293
     - 43,002
     - 62
     - 36,807
     - 111,624
     - -42.1
     - -17,907.1
     - 1,422
   * - ``gen_bank[1].u_bank``
     - 263,805
     - 43,002
     - 62
     - 36,751
     - 111,624
     - -41.6
     - -17,463.9
     - 1,418
   * - ``gen_bank[2].u_bank``
     - 264,048
     - 43,002
     - 62
     - 36,784
     - 111,624
     - -27.3
     - -7,919.3
     - 760
   * - ``gen_bank[3].u_bank``
     - 264,811
     - 43,002
     - 62
     - 36,684
     - 111,624
     - -124.9
     - -97,017.8
     - 2,530
   * - ``u_xbar``
     - 187,017
     - 27,374
     - 0
     - 24,693
     - 0
     - above +348.2
     - 0
     - 0
   * - ``gen_mem[0].u_mem_mgr``
     - 107,383
     - 20,816
     - 0
     - 15,212
     - 0
     - above +348.2
     - 0
     - 0
   * - ``gen_mem[1].u_mem_mgr``
     - 107,347
     - 20,816
     - 0
     - 15,198
     - 0
     - above +348.2
     - 0
     - 0
   * - ``gen_port[0].u_fe``
     - 71,908
     - 11,240
     - 12
     - 9,642
     - 989
     - -293.2
     - -5,079.3
     - 245
   * - ``gen_port[1].u_fe``
     - 71,896
     - 11,240
     - 12
     - 9,608
     - 989
     - -327.2
     - -64,497.1
     - 2,416
   * - ``gen_port[2].u_fe``
     - 71,950
     - 11,240
     - 12
     - 9,611
     - 989
     - -327.2
     - -64,497.1
     - 2,416
   * - ``gen_port[3].u_fe``
     - 72,280
     - 11,240
     - 12
     - 9,668
     - 989
     - -272.3
     - -75,621.7
     - 2,041
   * - ``u_pf``
     - 48,122
     - 6,551
     - 0
     - 6,501
     - 0
     - -120.2
     - -2,010.4
     - 49
   * - ``u_regs``
     - 14,493
     - 1,891
     - 0
     - 1,901
     - 0
     - +1,828.2
     - 0
     - 0
   * - ``u_maint``
     - 5,602
     - 828
     - 0
     - 731
     - 0
     - above +348.2
     - 0
     - 0
   * - (top level)
     - 877
     - 228
     - 0
     - 139
     - 0
     - +7,682.8
     - 0
     - 0
   * - total ``axl_l2c``
     - 1,818,832
     - 295,472
     - 296
     - 249,930
     - 450,450
     - -327.2
     - -351,995.3
     - 13,298

Worst setup paths outside the front ends: the banks' S3 (``u_tag/s3_word_q`` or ``s3_op_q``
through the way compare into the exclusive reservation table ``u_excl/valid_q`` and
``line_q``, and into the wait table ``u_wait``), -124.9 ps in bank 3; the prefetcher's training
table (``u_train/u_valid_q`` into ``u_train/table_o``), -120.2 ps.

Macros: per bank 30 ``fakeram7_2048x39`` (data) and 32 ``fakeram7_256x32`` (tags); per front end
12 ``fakeregfile_32x46`` (reorder buffer). Against the sign-off targets (section "Sign-off
targets"): 1,818,832 cells against at most 400,000 (missed, 4.5 times); standard-cell area 249,930
um2 against at most a third of the macro area, 150,150 um2 (missed: 0.55 of it); setup at least
+200 ps: missed on register paths (-277.4 ps in the front ends, -124.9 ps in the banks, -120.2 ps
in the prefetcher), met on the macro paths (+328.2 ps); hold at ``BC``: not met before layout
(-1.3 ps on the reorder buffers' macro write data, above).

Units and configuration
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Unit
     - Synthesis top
     - Instance and parameters
   * - ``bank``
     - ``axl_syn_bank``
     - ``axl_bank``, ``BankIdx`` 0
   * - ``port_fe``
     - ``axl_syn_port_fe``
     - ``axl_port_fe``, ``PortIdx`` 0
   * - ``xbar``
     - ``axl_syn_xbar``
     - ``axl_xbar``
   * - ``mem_mgr``
     - ``axl_syn_mem_mgr``
     - ``axl_mem_mgr``, ``MemIdx`` 0 (banks 0 and 1)
   * - ``pf``
     - ``axl_syn_pf``
     - ``axl_pf``
   * - ``maint``
     - ``axl_syn_maint``
     - ``axl_maint``
   * - ``regs``
     - ``axl_syn_regs``
     - ``axl_regs`` (both clock domains)

The configuration's integers come from the ``CFG_gateway`` line of ``cfg.mk`` (the flow's
``VERILOG_TOP_PARAMS``); ``AXL_CFG=controller`` or ``AXL_CFG=smoke`` in the environment of
``syn/synth_unit.sh`` selects another line (tried once, on the Controller register block: 3,230
cells, setup slack +986.9 ps; no other unit has been run in another configuration). Every unit
is synthesized once: the four banks, four front ends and two managers of Gateway are copies of
the one synthesized, differing only in their index.

Flow settings
-------------

``syn/flow.mk``: ``PLATFORM = asap7``; ``SYNTH_HDL_FRONTEND = slang``; ``SYNTH_ARGS = -noabc``
(the flow's own ABC mapping against the Liberty files still runs); an empty ``ADDER_MAP_FILE``;
``CORNER = WC`` for mapping, ``CORNERS = WC BC``; ``VERILOG_DEFINES = -D AXL_ASAP7 -D
OPENROAD_CLKGATE`` (the flow adds ``SYNTHESIS``), so that ``axl_ram_1p`` arrays over 4,096 bits map onto the fakeram macros;
``ABC_CLOCK_PERIOD_IN_PS = 2000``; ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` list the five
macros of ``rtl/common/asap7/axl_ram_1p_asap7.sv`` (``fakeram7_256x256``, ``fakeram7_64x256``,
``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_256x34``) and the three of
``axl_ram_2p_asap7.sv`` (``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``),
each with a single Liberty view that serves both corners; ``MACRO_PLACE_HALO = 2 2``.
``VERILOG_FILES`` is the package, the common cells, the ASAP7 macro modules and the unit's file
list with its nested lists expanded (for the whole top level: the ASAP7 macro modules and
``rtl/axl.f``).

Constraints
-----------

``syn/constraints.sdc`` (times in ps):

- ``core_clk`` on ``clk_i``, period 2,000; ``apb_clk`` on ``pclk_i``, period 10,000, where the
  design has that port (``axl_regs`` and the top level).
- Every input and output port has a maximum delay (setup) and a minimum delay (hold): the APB
  ports (``presetn_i``, ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
  ``pstrb_i``, ``pprot_i``, ``prdata_o``, ``pready_o``, ``pslverr_o``) against ``apb_clk``,
  every other port against ``core_clk``; the resets are inputs like the others (a known
  limitation, below).
- Maximum delays, as shares of the period outside the port (the launching side's
  clock-to-output and logic for an input, the receiving side's logic and setup for an output).
  The paths between units are bounded by complementary budgets: each unit is laid out and timed
  on its own, and at every boundary between two units the launching unit's output delay plus
  the receiving unit's input delay equal the period, so that a path between two units meets one
  cycle when both units meet their own constraints. No assembled top level of units placed
  together is timed. Two kinds of port:

  - top-level interface ports (the AXI subordinate and manager channels, APB, the
    interrupts): ``SOC_SHARE`` = 0.2 (400 ps at 500 MHz, 2,000 ps at 100 MHz), the budget the
    block is signed off with and that ``syn/integration.sdc`` gives the SoC. Each flow
    configuration names them in ``AXL_SOC_PORTS``: ``all`` for the whole top level
    (``syn/top/*.mk``), the AXI channel patterns ``aw_* w_* b_* ar_* r_*`` for the port front
    end and the memory-side manager, ``irq_*`` for the register block (whose APB ports are
    top-level ports by name in the SDC), ``none`` for the bank, crossbar, prefetcher and
    maintenance engine;
  - ports between two units: ``UNIT_SHARE`` = 0.5 (1,000 ps) each side, except where a unit has
    a combinational path from such an input to such an output: the crossbar (``req_ready_o``
    from ``req_valid_i`` and ``req_i`` through the bank hash and the per-bank queues' room,
    -495.4 ps beyond a 0.5/0.5 budget before layout; ``bank_rsp_ready_o`` from
    ``bank_rsp_valid_i``, ``bank_rsp_i`` and ``rsp_ready_i``) and the memory-side manager
    (``wb_ready_o`` from ``wb_valid_i``, ``refill_ready_o`` from ``refill_valid_i``). Those
    ports take 0.3, leaving 40% of the period for the logic between them, and the ports on the
    other side of the same nets take 0.7 (``req_valid_o``, ``req_o``, ``req_ready_i``,
    ``rsp_ready_o`` of the front end, prefetcher and maintenance engine; ``rsp_valid_o``,
    ``rsp_o``, ``rsp_ready_i``, ``wb_valid_o``, ``wb_ready_i``, ``refill_valid_o``,
    ``refill_ready_i`` of the bank), so that the whole path through three units fits one
    period; ``AXL_PORT_SHARES`` of the unit's configuration lists them (``pattern=share``).
    The list of such paths was taken with OpenSTA on the synthesized netlists of the crossbar,
    the memory-side manager, the register block and the maintenance engine (Controller, the
    settings of ``make pnr``); the bank, the port front end and the prefetcher were not
    checked for such paths. An unlisted one fails the unit's own timing only where its input
    and output shares add up to the period or more: between two ports at the default 0.5 (no
    time left inside the unit), or from or to a port at 0.7. Where they add up to less (a port
    at 0.3, or a top-level port at 0.2, on either end: 0.3 + 0.5, 0.2 + 0.5, 0.3 + 0.3,
    0.2 + 0.2), the unit keeps the rest of the period for it (20% to 60%), and a path that fits
    passes without being listed; since the shares at each boundary add up to the period, the whole path across
    the units still fits one cycle when every unit meets its constraints.

  A pattern of ``AXL_SOC_PORTS`` or ``AXL_PORT_SHARES`` that matches no port, a port named by
  two share entries or by both lists, and an unset ``AXL_SOC_PORTS`` stop the SDC with an
  error: a configuration cannot constrain nothing by a misspelt name.
- Minimum delays, for the hold checks at the fast corner (RVT FF Liberty): 32 ps at every input
  (``IN_MIN_DELAY``), the smallest clock-to-output of the library's edge-triggered flops
  (``DFFHQNx1_ASAP7_75t_R``, ``CLK`` to ``QN``, 32.2 ps falling at the smallest slew and load),
  a safe minimum for any launching flop of the library: the flow does not map that flop, and
  the flops of its netlists are slower (``DFFASRHQNx1_ASAP7_75t_R``, the asynchronously reset
  flop, 36.5 ps; ``DFFHQx4_ASAP7_75t_R`` 46.2 ps). Every input is launched by a flop of the SoC
  or of a neighbouring unit on the same clock edge, and no wire or logic after that flop is
  counted. -35 ps at every output (``OUT_MIN_DELAY``), minus the hold time of a receiving flop
  (``DFFASRHQNx1_ASAP7_75t_R``, ``D`` to ``CLK``, 34.6 ps, the largest entry of its hold table;
  ``DFFHQx4_ASAP7_75t_R`` 33.8 ps), with no credit for the receiving side's wire or logic. A
  macro input that is reached from a port needs the macro's own 50 ps hold.
- Every port delay names the clock pin of one flip-flop of its clock as reference pin
  (``-reference_pin``), so that after clock-tree synthesis it counts from the clock's arrival
  at a leaf of the design's own tree, as the flop on the other side of the port hangs on a tree
  balanced with it; skew between the two trees is not modelled. Counted from the ideal edge at
  the clock port instead, every input's hold check carries the whole insertion delay of the
  capturing tree: after clock-tree synthesis without repair (the flow's ``4_1_cts`` with
  ``SKIP_CTS_REPAIR_TIMING=1``, Controller), the memory-side manager's tree was 187 to 258 ps
  at ``BC`` and 290 to 428 ps at ``WC``, the crossbar's 254 to 367 ps and 415 to 541 ps, and
  the worst hold slack at an input path -230.1 and -354.4 ps (manager, ``BC`` and ``WC``) and
  -309.3 and -466.1 ps (crossbar), while the register-to-register paths held (+3.0 ps and more);
  with the reference pin the same blocks had -16.4 and -11.0 ps (manager) and -46.9 and
  -42.5 ps (crossbar), within reach of the flow's hold repair.
- Inputs are driven by a ``BUFx2_ASAP7_75t_R``; each output carries 4 fF.
- Four path exceptions, per pair of clocks, two each way between ``core_clk`` and ``apb_clk``
  (where the design has both), and one case analysis. Every signal between the domains passes
  the cells of ``rtl/common``: the register block's two ``axl_cdc_handshake`` crossings
  (request into the core domain, response back) with their request and acknowledge levels
  through ``axl_sync``; the resets enter from their ports through ``axl_rst_sync`` and are not
  crossings.

  - ``set_max_delay -ignore_clock_latency`` (OpenSTA's datapath-only form; OpenSTA 3.1.0
    refuses ``-datapath_only``) of one core period (2,000 ps, ``CDC_MAX_DELAY``) for setup,
    twice: ``-from core_clk -to apb_clk`` and ``-from apb_clk -to core_clk``.
    Reason: the destination copies a handshake's held payload after the request has passed two
    synchronizer stages, at least one destination period after the request reached the first
    stage; one core period is the shorter destination period, so a payload path within it has
    settled when it is copied. The same bound on the request and acknowledge levels bounds the
    time each level takes to reach its synchronizer, which keeps the latency of the cell's
    header. Clock latency is left out: the clocks' edges have no relation. Declaring the clocks
    asynchronous instead would leave these paths untimed in layout.
  - ``set_false_path -hold``, twice, the same two directions. Reason: with no phase relation
    between the clocks there is no edge pair to check hold against; a synchronizer resolves a
    level that changes at its sampling edge, and a payload is held from before its request
    until after its acknowledge.
  - ``set_case_analysis 0`` on ``test_mode_i`` (every design that has the port: the top level
    and every unit with a clock gate or a reset synchronizer). Reason: the input is static and
    0 in functional operation (``integration.rst``, "Test and DFT"); 0 selects the clock gates'
    functional enables and the synchronized resets, so the test-mode paths (the gates' test
    enables, the reset synchronizers' bypass) are not timed. The scan-mode constraints belong to
    the SoC's DFT flow.

  ``syn/sta.tcl`` lists the worst path into each endpoint group between the two clocks
  (``=== Clock-domain crossing`` in ``sta_setup.rpt``), so that a crossing that bypasses the
  cells shows up as an endpoint that is neither a synchronizer's first stage nor a handshake's
  destination register.

There is no clock uncertainty: the figures are the specification's clock with nothing added or
removed. Recovery and removal checks are off in ``syn/sta.tcl`` before layout (see above).

Known limitation, raw reset pins: ``presetn_i`` (the top level and the register block) and the
top level's ``rst_ni`` go from the pins straight into the reset synchronizers
(``axl_rst_sync``: the chain's asynchronous clear and the test-mode bypass), and
``syn/constraints.sdc`` times them as ordinary inputs, with no false path, in every run of the
flow: ``presetn_i`` against ``apb_clk``, ``rst_ni`` against ``core_clk``. (A unit's own
``rst_ni`` is the synchronized core reset from the top level's synchronizer, a real
synchronous path.) The layout's recovery and removal checks (on in OpenSTA by default) then
time the raw pins into the synchronizers' clear pins against the port delays, the removal
against the 32 ps minimum input delay (the removal time of ``DFFASRHQNx1_ASAP7_75t_R``'s
``RESETN`` is 17.5 to 67.5 ps at the fast corner), and the hold repair may add buffers on those nets that
the design does not need: a reset synchronizer's first stage is asynchronous by design, and the
recovery and removal of the deassertion are timed at the synchronizer's output, from the
chain's last flop into the domain's flops. ``syn/integration.sdc`` sets a false path through
both pins for that reason.

RAM mapping on the macros
-------------------------

With ``AXL_ASAP7``, ``axl_ram_1p`` arrays over 4,096 bits are tiled onto the fakeram macro type
of the least footprint, and ``axl_ram_2p`` arrays over 4,096 bits onto the fakeregfile macro
type of the least footprint (``common_cells.rst``). The one two-port user over 4,096 bits is
the front end's reorder buffer: its line storage is two arrays of 256 bits x 32 slots per port
(each half of every slot's line, 8,192 bits), six ``fakeregfile_32x46`` each, 12 per port on
both shipped configurations (``fe.rst``, "Line storage and beat generator"). One array per beat
position would be 32 x 128 bits on Gateway, 4,096 bits, and stay in flops.

Effect on the front end, measured with the per-unit flow on the Controller configuration
(``AXL_CFG=controller NUM_CORES=1 syn/synth_unit.sh -o OUT -j 1 port_fe``, 2026-12-19), on
commit ``d987ee8`` and on its parent commit ``da8c9c7`` (line storage in flops,
eight arrays of 32 x 64 bits):

.. list-table::
   :header-rows: 1
   :widths: 22 13 11 8 14 13 19

   * - RTL
     - Cells
     - Flops
     - Macros
     - Std-cell area (um2)
     - Macro area (um2)
     - WNS setup (ps), worst path
   * - ``da8c9c7``, flops
     - 152,549
     - 27,557
     - 0
     - 20,900
     - 0
     - +200.6, ``rsp_i`` to ``r_o``
   * - ``d987ee8``, 12 ``fakeregfile_32x46``
     - 64,009
     - 10,661
     - 12
     - 8,691
     - 989
     - -76.3, ``rsp_i`` to ``r_o``

The worst path of both is the response's input to the R channel's output (1,200 ps between
the port delays), through the bypass's select of the slot's attributes by the response's slot
index; it does not pass the line storage. In the new run ABC put 13 buffers on that index
(seven in the old one) before its fanout into the 32-way attribute selects. The
register-to-register worst is +532.3 ps (``u_rd_split.u_ar_queue.rd_ptr_q`` to
``u_rob.dep_q``) against +522.6 ps before. Hold at the fast corner: +31.0 ps (+36.2 ps
before); the unit's inputs have a drive cell and an input delay, which the whole top's
crossbar register in front of the macros does not (next section). The bank's arrays,
as synthesized (the Controller and third configuration checked by Yosys elaboration of the
bank only):

.. list-table::
   :header-rows: 1
   :widths: 16 22 30 32

   * - Configuration
     - Array (words x bits)
     - Macros
     - Bits used of the macros' width
   * - Gateway
     - data, 4,096 x 576
     - 30 ``fakeram7_2048x39`` (2 rows of 15)
     - 576 of 585 (98%)
   * - Gateway
     - tag, one per way, 256 x 39
     - 2 ``fakeram7_256x32`` per way, 32 in all
     - 39 of 64 (61%)
   * - Controller
     - data, 256 x 576
     - 3 ``fakeram7_256x256``
     - 576 of 768 (75%)
   * - third configuration
     - data, 512 x 576
     - 6 ``fakeram7_256x256`` (2 rows of 3)
     - 576 of 768 (75%)

The Controller's and the third configuration's tag arrays (64 x 41) and every replacement-state
array (Gateway 256 x 15) are at or below 4,096 bits and stay flops.

Shape not covered: the macro list has no 256-word macro of 39 or more bits and at most
64 bits, so each Gateway tag way takes two ``fakeram7_256x32`` and leaves 25 of 64 bits unused,
with two macros' halos per way. The platform's ``fakeram_256x64`` (256 x 64, the same Liberty
area as two ``fakeram7_256x32``, one instance) is not in the wrapper's list; adding it would
halve the tag macro count to 16 per bank at the same unused width. Every other shape is covered.

Reports
-------

``syn/synth_unit.sh`` writes, per unit, into ``OUT/<unit>/``: ``flow.log`` and ``work/`` (the
flow's results, logs and reports, among them ``synth_stat.txt`` and ``1_2_yosys.v``),
``sta_setup.rpt`` and ``sta_hold.rpt``, and ``summary.txt``. Each report has the worst path in
full (fanout, capacitance, slew, net names), the worst register-to-register path in full,
the worst path of each named path of the unit (``AXL_STA_PATHS`` in its ``syn/units/`` file:
``label:from:to``, each a pin pattern, ``regs`` for every register or ``-`` for any), every
failing endpoint, the worst path into each of the first 40 endpoint groups (a group is one
register, bus or macro pin with its bit and generate indexes dropped; one line each with slack,
logic levels, endpoint and startpoint) and the constraint check. A named path whose pattern
matches no pin stops the run (``macros`` names the clock pins of every macro as a start and
their other input pins as an end). The table of all units goes to ``OUT/table.txt`` and to
standard output. Each report also lists the paths between ``core_clk`` and ``apb_clk`` per
endpoint group, both ways (``=== Clock-domain crossing``, and ``cdc_endpoints`` in the
summary). A configuration with ``SYNTH_HIERARCHICAL = 1`` (``syn/top/``) adds ``local_figures.txt``,
``sta_setup_units.txt``, ``sta_hold_units.txt`` and ``units.txt`` (section "Whole top level"),
and its cells, flops and areas in ``summary.txt`` are the sums of ``local_figures.txt``.

Figures per unit:

- cells: instances in the netlist after mapping (macros included); flops: edge-triggered cells;
- area: standard cells from the synthesis statistics, macros from their Liberty area (no
  halo);
- WNS and TNS of setup at the slow corner over every path of the unit (register and port), in
  ps; failing endpoints: endpoints with negative setup slack;
- levels of the worst setup path: cells after the startpoint that are not a buffer or an
  inverter, over all cells after the startpoint;
- the worst register-to-register setup slack, which does not depend on the port delays;
- the worst hold slack at the fast corner.

The script exits with status 1 when a step fails, times out or leaves no figure, and when a unit
has negative setup slack. Hold slack is reported and does not set the exit status: before
layout, with ideal clocks, it is not a hold check of the design.

Results
-------

Last run: ``make synth-units`` on the RTL of commit ``d0f5c1c`` (Yosys 0.69, OpenROAD 26Q2,
OpenSTA 3.1.0), two units at a time with ``NUM_CORES=2``: 8 minutes 39 seconds of wall-clock on
a shared 8-core machine, of which the bank's synthesis took 5 minutes 17 seconds and its two
OpenSTA runs about 2 minutes. Two earlier runs of the same RTL gave the same figures. The bank
was run again (``make synth-units SYNTH_UNITS=bank``, 13 minutes on a busy machine) after its
last change (maintenance cleans answered after the write-back acknowledgement): its row below
is that rerun; the bank's per-stage rows further down are from the first run.

These figures predate the current RTL. Every unit's sources (and the shared package) have
changed since the measured commits; among the changes are the bank's wait table, exclusive
reservations and per-word poison, the crossbar's per-bank queues, the memory-side manager's
refill wait table and poison signals, the prefetcher's credit rule, the maintenance engine's
way-mask and barrier commands and the register block's error queue, injection and performance
counters. The column "Measured on" names the RTL of each row. Two units have later figures in
their own documents, from ``make synth-units SYNTH_UNITS=<unit>`` on their reworked RTL: the
crossbar document ("Timing") and the memory-side manager document ("Timing"). The other units
have not been synthesized again.

.. list-table::
   :header-rows: 1
   :widths: 9 8 7 6 8 8 7 7 7 8 7 18

   * - Unit
     - Cells
     - Flops
     - Macros
     - Std-cell area (um2)
     - Macro area (um2)
     - WNS setup (ps)
     - Failing endpoints
     - Levels (logic/all)
     - Reg-to-reg slack (ps)
     - WNS hold, BC (ps)
     - Measured on
   * - bank
     - 201,238
     - 34,603
     - 62
     - 27,798
     - 111,624
     - +9.3
     - 0
     - 11/20
     - +9.3
     - +36.3
     - the bank rerun committed as ``5c8b400``; predates the current RTL (no wait table,
       no exclusive reservation table, no per-word poison)
   * - port_fe
     - 141,759
     - 25,300
     - 0
     - 19,486
     - 0
     - +576.6
     - 0
     - 17/21
     - +876.8
     - +37.9
     - commit ``d0f5c1c``; predates the current RTL
   * - xbar
     - 88,549
     - 15,118
     - 0
     - 12,657
     - 0
     - +461.6
     - 0
     - 9/15
     - +1,099.2
     - +38.2
     - commit ``d0f5c1c``, a crossbar without queues (one head per requester); predates
       the current RTL
   * - mem_mgr
     - 101,180
     - 20,223
     - 0
     - 14,704
     - 0
     - +764.9
     - 0
     - 3/8
     - +1,307.8
     - +37.0
     - commit ``d0f5c1c``, a manager without the refill wait table and poison; predates
       the current RTL
   * - pf
     - 21,404
     - 2,321
     - 0
     - 2,777
     - 0
     - +367.1
     - 0
     - 21/22
     - +654.6
     - +38.1
     - commit ``d0f5c1c``; predates the current RTL
   * - maint
     - 3,592
     - 537
     - 0
     - 460
     - 0
     - +1,223.3
     - 0
     - 8/8
     - +1,442.3
     - +39.1
     - commit ``d0f5c1c``, an engine without way-mask and barrier commands; predates the
       current RTL
   * - regs
     - 4,829
     - 791
     - 0
     - 659
     - 0
     - +899.6
     - 0
     - 11/15
     - +1,066.5
     - +30.8
     - commit ``d0f5c1c``; predates the current RTL

On the measured RTL every unit met setup at 500 MHz at the slow corner before layout, with no
failing endpoint.
The bank meets it by 9.3 ps only, which placement and wire delay will not leave standing (next
section). Summed over the Gateway instances (four banks, four front ends, two managers, one of
each other unit) the units hold about 1.69 million cells and 0.45 mm2 of macros (no halo);
the top level itself has not been synthesized.

Worst paths
-----------

Worst setup path of each unit in the run of "Results" (start and end as named in the netlist; a
bus bit of a port is the bit of its packed record). Like the figures above, these paths predate
the current RTL:

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Unit
     - Slack (ps)
     - Path
   * - bank
     - +9.3
     - ``u_bank.s4_op_q[9]`` (``s4_op_q.mshr[0]``, the MSHR index of a FILL in S4) through
       the MSHR file's install read (``axl_mshr``, ``inst_idx_i`` selecting ``inst_line_o``,
       a 16-to-1 multiplexer), the S4 tag entry (``p_tag_write`` in ``rtl/bank/axl_bank.sv``:
       ``tag_entry.line = m_inst_line``), ``tag_of`` and the shared SECDED encoder of
       ``rtl/bank/axl_bank_tag.sv`` (``wr_bits``, ``u_enc``, ``wr_word``) into ``wd_in`` of
       every way's tag macros (``u_bank.u_tag.gen_way[*]...u_macro/wd_in``, 50 ps setup).
       1,941 ps arrival: 500 ps of buffer chain on the index (nine ``BUFx2`` levels), five
       levels of multiplexer, a 532 ps ``AOI21x1`` driving 18 loads (the tag bit into the
       encoder), four XOR levels, the last a 307 ps ``XOR2x2`` driving the 16 ways' macro pins.
       The same path ends in the data macros' ``addr_in`` (``m_inst_way`` into the address)
       at +167.9 ps.
   * - port_fe
     - +576.6
     - ``csr_i.spm_ways`` (bit 74 of ``csr_i``) through the scratchpad window map into
       ``u_fe.u_spm_map.way_o`` (``rtl/fe/axl_fe_spm_map.sv``); register to register:
       ``u_fe.u_rd_split.alloc_meta_o`` to ``u_fe.u_rob.alloc_slot_o``, +876.8 ps
   * - xbar
     - +461.6
     - ``req_i[0].qos`` (port 0's QoS, bit 657 of ``req_i``) through a bank's QoS arbiter
       (the weighted arbiter of that RTL, since removed) to port 3's ``req_ready_o[3]``, within the 1,200 ps left between the
       port delays; register to register: the prefetcher's input stage
       (``gen_head[4].gen_aux.u_aux_stage``) into its skid register, +1,099.2 ps
   * - mem_mgr
     - +764.9
     - ``wb_valid_i[0]`` through the write-back arbiter to ``wb_ready_o[1]``, 3 logic
       levels; register to
       register: a completion FIFO's read pointer to the assembly RAM read register,
       +1,307.8 ps
   * - pf
     - +367.1
     - ``csr_i.pf_enable`` (bit 33, ``en_i`` of ``axl_pf_evt``) through the fall-through
       event FIFOs, the round-robin arbiter and the page decrement (``page - 1``, mapped as a
       ripple borrow chain of OR gates) into ``u_pf.u_evt.out_o``
       (``rtl/pf/axl_pf_evt.sv``), 21 logic levels; register to register:
       ``u_pf.u_train.table_o`` to ``u_pf.u_issue.sent_d``, +654.6 ps
   * - maint
     - +1,223.3
     - ``cmd_i`` into the command queue storage; register to register: the 34-bit position
       increment, ``pos_q``, +1,442.3 ps
   * - regs
     - +899.6
     - ``mnt_busy_i`` into the partition-way register (``u_regs.i_file.csr_o``, field
       ``part_ways``; ``rtl/regs/axl_regs_file.sv``); register to register: from the request
       crossing's data register into the same field, +1,066.5 ps

Bank stages against the estimates of ``bank.rst`` ("Timing"). ``syn/units/bank.mk`` names
these paths (``AXL_STA_PATHS``), so every run reports them in ``sta_setup.rpt`` and
``summary.txt`` (``setup_path_<label>_*``):

.. list-table::
   :header-rows: 1
   :widths: 12 32 12 10 34

   * - Label
     - From, to
     - Arrival (ps)
     - Slack (ps)
     - Levels (logic/all) and remark
   * - ``s3_tag``
     - the S3 tag words ``u_bank.u_tag.s3_word_q``, any endpoint
     - 1,557
     - +409.3
     - 27/32: a way's SECDED decoder, compare and decision into the front's queue count
       ``u_bank.u_front.cnt_q``; estimate about 30 levels, 1.5 ns
   * - ``s3_dec``
     - any register, the S4 decision register ``u_bank.s4_dec_q``
     - 1,462
     - +518.0
     - 26/31, from ``u_bank.s3_op_q``
   * - ``s6_amo``
     - the atomic unit's S6 registers ``u_bank.u_amo.s6_*``, any endpoint
     - 1,215
     - +765.9
     - 26/28: ALU and lane merge into the merge buffer ``u_bank.u_data.u_wmb.data_q``;
       estimate about 1.7 to 1.8 ns
   * - ``s4_tag_wr``
     - any register, the tag macros' ``wd_in``
     - 1,941
     - +9.2 (+9.3 in the rerun)
     - 10/19: the worst path of the bank (above)

Other bank endpoints from the per-group list: S5, from the data array's row-select register
(``u_tiles.rd_row_q``) through the 576-bit row multiplexer, the data decode and the forwarding
multiplexer into the S6 operand registers (``u_bank.u_amo.s6_base_q``), +533.9 ps; from
``csr_i.part_ways`` (bit 188 of ``csr_i``) through the S3 decision into ``u_bank.s4_dec_out``,
27 logic levels, +221.2 ps after the 400 ps input delay.

Risks for layout
----------------

- Bank S4 tag write (``s4_op_q.mshr`` to the tag macros, +9.3 ps). The logic is short (ten
  levels); most of the 1,941 ps is electrical: the buffer chain of the FILL's MSHR index,
  which selects among 16 entries' install fields, a ``AOI21x1`` driving 18 loads (532 ps) and
  the one SECDED encoder's ``XOR2x2`` driving 16 tag ways' macros (307 ps). The layout flow's
  repair resizes and buffers such nets, and placement adds the wire from one encoder to 16
  macros spread over the bank; whether the path holds after layout is not known, and no other
  bank path is this close. RTL options, each to be checked against the bank's
  hazards: read the install fields of the MSHR named by ``s3_op_q.mshr`` at S3 into S4
  registers, so that S4 starts from flops (the pending write mask, which sets ``dirty``, can
  still change by a merge in that cycle and must be forwarded); or register the encoded tag
  word and write the tag macros one cycle later (which lengthens the set-hazard window by one
  cycle); or one encoder per group of ways. The data macros' ``addr_in`` from the same index
  (+167.9 ps) has the same start.
- The other units keep more than 360 ps at every endpoint; their I/O paths use the 400 ps
  budgets of the SDC, which the top level must meet between units.
- Hold has not been checked with a clock tree; the macros need 50 ps of hold on every pin. In
  the Controller whole top the reorder buffers' ``fakeregfile_32x46`` write data pins already
  miss it by 1.3 ps with ideal clocks (fed straight from the crossbar's response register); the
  layout flow's hold repair (and ``HOLD_SLACK_MARGIN``) is where such a path gets its delay.
- The front end's AR path: in the Controller whole top the port's AR inputs reach the reorder
  buffer's allocation registers through the AR queue and the read splitter in one cycle
  (-308.1 ps with the 400 ps input delay, -176.4 ps from the AR queue's read pointer).

Layout
------

``make pnr`` (``syn/pnr/pnr.mk``, outside CI) takes each unit of the Controller configuration
that has at most 40,000 cells through the whole stock OpenROAD flow on ASAP7, from the unit's
RTL to a routed, filled and timed block, one unit at a time, and then reads the flow's reports
into one table (``syn/pnr/report.py``, ``$(BUILD)/pnr/table.txt``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``syn/pnr/config.mk``
     - the flow configuration of every unit (``AXL_PNR_UNIT`` names the unit): the synthesis
       settings of ``syn/units/<unit>.mk`` and ``syn/flow.mk`` with the ``CFG_controller`` line
       of ``cfg.mk``, then the floorplan (``CORE_UTILIZATION = 40``; 12 for ``maint``, 16 for
       ``pf`` and 5 for ``xbar``, whose pins need the longer edges; 20 with a 5 um
       ``MACRO_PLACE_HALO`` for ``mem_mgr``, whose macros need room for their pin escapes:
       "Results of the layout"; the platform's placement density plus
       ``PLACE_DENSITY_LB_ADDON = 0.10``), the power grid and ``HOLD_SLACK_MARGIN = 20``
   * - ``syn/pnr/pdn.tcl``
     - the power grid (``PDN_TCL``): the platform's standard-cell grid, and macro grids that
       add M5 stripes across each macro connected M4-M5 and M5-M6 (the fakeram and
       fakeregfile macros have their power pins on M4, which the platform's grid leaves
       unconnected)
   * - ``syn/constraints.sdc``
     - the one SDC of synthesis and layout (section "Constraints"): 500 MHz on ``clk_i``,
       100 MHz on ``pclk_i``, input and output delays on every port, the clock-domain crossing
       bound; the flow propagates the clocks after clock-tree synthesis
   * - ``syn/pnr/sta_corner.tcl``
     - the timing of the finished block at one corner (OpenROAD with that corner's Liberty
       files only, the flow's ``6_final.odb``, ``6_final.sdc`` and the OpenRCX parasitics
       ``6_final.spef``, propagated clocks) and the count of signal nets without a wire
   * - ``syn/pnr/report.py``
     - the table: per unit, cells, macros, area and utilisation (finish metrics), setup and
       hold WNS and TNS at ``WC`` and at ``BC`` (``sta_corner.tcl``), the detailed router's
       DRC count and wire length, the run time of the flow

Flow settings: those of ``syn/flow.mk`` (``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS =
-noabc``, the RAM wrapper's macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``CORNERS =
WC BC`` with ``WC_LIB_FILES`` and ``BC_LIB_FILES``, ``MACRO_PLACE_HALO = 2 2``, an empty
``ADDER_MAP_FILE``), an explicit ``WORK_HOME`` of ``$(BUILD)/pnr/<unit>``, ``NUM_CORES``
threads (default 3); the outer make's ``MAKEFLAGS`` are not passed to the flow's make.
``PNR_UNITS`` (default ``mem_mgr maint pf regs xbar``) and ``PNR_TIMEOUT`` (seconds of flow
per unit, default 7,200) can be set; ``make pnr-table`` prints the table of the units already
run.

The target fails when a unit's flow fails or times out, when a report or a figure is missing
(a missing report is a failure, never a zero), and when a unit has a net without a wire, a
detailed-router DRC violation, or a negative setup or hold slack at either corner. A setup
slack at ``WC`` below 200 ps (10% of the core period, the goal) is marked in the table and does
not fail the target.

Units: the Controller configuration has one bank (78,235 cells in ``make synth``) and two port
front ends (about 55,000 cells each), which are over 40,000 cells and wait for the data path
rework (``known_issues.rst``); the write-back buffer is inside the bank, not an instance of the
top level. The units that fit are the memory-side manager (``mem_mgr``, 13
``fakeregfile_32x46`` macros), the maintenance engine (``maint``), the prefetcher (``pf``), the
register block (``regs``, both clock domains) and the crossbar (``xbar``), each synthesized on
its own through its wrapper of ``syn/wrap/`` (ports of the unit are ports of the block, under
the SDC's input and output delays).

Results of the layout
~~~~~~~~~~~~~~~~~~~~~

Runs of 2026-12-20 with the present constraints (section "Constraints": minimum port delays,
complementary unit budgets, every port delay counted from a leaf flop's clock pin), ``make
BUILD=<dir> pnr PNR_UNITS=<unit> NUM_CORES=2``, up to five layouts at once on the 8-core, 23 GB
machine beside a synthesis, top-level test builds and, at the end, a ``.ci/run`` (load average 10
to 30). The RTL of every unit is that of this version: no file of a unit, the common cells or
the package changed after the runs' commits (``b9ff956`` for ``mem_mgr``, ``regs`` and
``xbar``, ``23ea5cd`` for ``maint``, ``fb0e79e`` for ``pf``), except the prefetcher's package
``rtl/pf/axl_pf_pkg.sv``, where the width ``ReissueW`` is now written as
``$clog2(MaxReissue + 1)``, the same width 2, which changes no logic, and the crossbar's
``rtl/xbar/axl_xbar.sv`` and ``rtl/xbar/axl_xbar_voq.sv``, whose shared header buffers are built
only with more than one bank: eqy proved the crossbar of the Controller configuration at the
RTL of commit ``843c07c`` equivalent to that of commit ``148cdd4`` (the files as laid out), all
359 partitions, with only the clock-gate cell ``axl_clk_gate`` kept as a black box (its source
is the same on both sides); a one-off proof on a wrapper of ``axl_xbar`` with
``axl_pkg::CfgController``, not part of ``make formal``. The same set-up on the smoke point's
configuration (two banks) fails, as it must. ``syn/pnr/config.mk`` is as committed.

- ``maint``: passed (table below; 4,654 s). Its wrapper now passes ``mnt_range_o`` through
  (the earlier runs' wrapper left it unconnected, so the range register and its logic were
  removed from the unit's synthesis and layout; ``make lint-wrap`` now fails on such a port):
  4,198 cells against 3,746 before.
- ``mem_mgr``: passed (table below). The flow ran 7,942 s, past the 7,200 s ``PNR_TIMEOUT``:
  the time-out's process was stopped at 5,869 s, in the detailed router's second repair pass,
  so that the run could finish (the detailed router ended with 0 violations). Its last step,
  the GDS merge, then failed: the platform allows an empty layout cell for its ``fakeram``
  macros only (``GDS_ALLOW_EMPTY``), not for ``fakeregfile_32x46``; ``syn/pnr/config.mk`` now
  allows both, and the flow was run again from its results for that step (22 s, status 0).
- ``pf``: passed (table below; 3,713 s), on the prefetcher RTL of this version (registered PMU
  strobe, register fields and window registered): setup +172.2 ps at ``WC``, under the +200 ps
  goal of section "Sign-off targets" and above the specification's 0.
- ``xbar``: not finished. With ``HOLD_SLACK_MARGIN`` 0 for this unit (it has no macro; the
  earlier two attempts with 20 ps reached the flow's buffer limit), clock-tree synthesis
  repaired hold on 914 endpoints (worst -45.7 ps before, +0.014 ps after, 1,512 buffers) and
  global routing left one endpoint to repair (the flow's slack after it +80.9 ps). The first
  detailed routing was killed by the kernel for memory (5.7 GB resident, five layouts and test
  builds on the machine); a second, run from the global-route result, was still in its first
  pass after 35 minutes when the runs ended.
- ``regs``: not finished. Through global routing; the detailed router had 2,744 violations
  after its first pass and 324 after its second, and was stopped in its third, past the 7,200 s
  ``PNR_TIMEOUT`` (its time-out was lifted at 5,869 s as for ``mem_mgr``, then the run was
  stopped to free the machine for a ``.ci/run``). Its 40% core is the most congested of the
  units; a lower ``CORE_UTILIZATION`` is the next attempt.

``syn/pnr/report.py`` (``make pnr-table``) on the routed blocks of these runs (slacks from
``sta_corner.tcl`` with the OpenRCX parasitics and propagated clocks, in ps; TNS 0 wherever the
WNS is positive; cells without the physical-only cells):

.. list-table::
   :header-rows: 1
   :widths: 10 8 6 8 7 9 9 9 9 6 7 9 8

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Util. (%)
     - Setup WNS, WC
     - Setup WNS, BC
     - Hold WNS, WC
     - Hold WNS, BC
     - DRC
     - Nets without wire
     - Wire (um)
     - Run (s)
   * - ``maint``
     - 4,198
     - 0
     - 579
     - 13.1
     - +210.8
     - +406.2
     - +31.1
     - +29.5
     - 0
     - 0
     - 18,003
     - 4,654
   * - ``mem_mgr``
     - 6,938
     - 13
     - 2,320
     - 23.9
     - +217.7
     - +605.8
     - +33.6
     - +11.6
     - 0
     - 0
     - 83,686
     - 7,964
   * - ``pf``
     - 7,948
     - 0
     - 1,073
     - 17.2
     - +172.2
     - +379.6
     - +24.6
     - +23.3
     - 0
     - 0
     - 37,187
     - 3,713

Runs of the earlier constraints' and RTL's attempts (the first ``mem_mgr`` and ``xbar``
attempts with delays from the ideal clock edge, the ``pf`` run with the combinational PMU
strobe) are those of the previous version of this document: ``xbar`` twice stopped in
clock-tree synthesis at the flow's buffer limit (``[ERROR RSZ-0060] Max buffer count
reached``; -425.9 ps left with delays from the ideal edge, -20.3 ps with the reference pin and
20 ps of hold margin), ``mem_mgr`` stopped there once (-307.3 ps, ideal edge) and was killed by
the kernel for memory in detailed routing once, ``regs`` was stopped by the 7,200 s time-out in
detailed routing, and ``pf`` routed with setup -483.2 ps on the path ``req_ready_i`` to
``pmu_pf_issued_o`` (now a flop).

Earlier runs, on the RTL of commit ``036b452`` with the earlier constraints (20% outside every
port, no minimum delays, delays from the ideal edge):



Runs on the RTL of commit ``036b452``, one layout at a time with
``NUM_CORES=2`` on the 8-core machine shared with other jobs (load average 25 to 33):

- ``maint``, first attempt (``CORE_UTILIZATION = 40``): stopped by the pin placer after
  placement without pins: ``[ERROR PPL-0024] Number of IO pins (1744) exceeds maximum number of
  available positions (1472). Increase the die perimeter from 147.45um to 167.42um.`` A unit
  laid out alone has every internal bus as pins (the register values ``csr_i``, the requests and
  responses of its neighbours), and the pin placer puts at most one pin per two tracks (M4 on
  the left and right edges, M5 on the top and bottom, about one per 0.1 um of perimeter). The
  port bits of each wrapper (Yosys ``read_slang`` and ``portlist`` on the flow's own file list
  and parameters): ``maint`` 1,744, ``pf`` 1,672, ``mem_mgr`` 1,506, ``regs`` 685, ``xbar``
  6,732. With a 40% core (estimated from the synthesized areas: about 0.1 um of perimeter per
  position), ``maint`` and ``xbar`` do not fit their pins, ``pf`` fills about 87% of its
  positions and ``mem_mgr`` about 60% (its first run, below, had 41%). The cores
  are now sized for about 0.16 um of perimeter per pin (``syn/pnr/config.mk``): ``maint`` 12%,
  ``pf`` 16%, ``xbar`` 5%; ``regs`` keeps 40%; ``mem_mgr`` 20% with a 5 um macro halo.
- ``maint``, second attempt (12%, ``make BUILD=build/pnr pnr PNR_UNITS=maint NUM_CORES=2
  PNR_TIMEOUT=5400``, started 04:52 UTC): core 4,036 um2, 4,453 instances after clock-tree
  synthesis (13.0% utilisation); the flow's own worst slack over both corners (its parasitics
  estimates, not the table's figures): setup +934.6 ps at the floorplan, +770.6 ps after
  placement, +954.6 ps after clock-tree synthesis, +933.2 ps after global routing; hold
  +37.0, +39.3, +39.7 and +40.5 ps; global routing 20,765 um, no antenna violation. Stage
  times: synthesis 27 s, floorplan with macro placement, tap cells and power grid 2 min 13 s,
  placement 4 min 6 s, clock-tree synthesis 1 min 30 s, global routing 6 min 49 s, detailed
  routing 57 min 12 s (34 min of CPU, 2.9 GB peak): pin access 6 min, the first pass 24 min 28 s
  (447 violations left), the first repair pass 24 min 25 s (37 left), the second 1 min 14 s
  (3 left), the guide-tile pass 5 s (0 left); no antenna violation. Fill
  and final stages 1 min 27 s; the whole flow 4,533 s (``run.txt``). The target passed and
  printed the table below.

``make BUILD=build/pnr pnr PNR_UNITS=maint NUM_CORES=2 PNR_TIMEOUT=5400`` (``syn/pnr/report.py``;
slacks from ``sta_corner.tcl`` on the routed block with the OpenRCX parasitics and propagated
clocks, in ps; the setup goal is +200 ps at ``WC``):

.. list-table::
   :header-rows: 1
   :widths: 10 8 6 8 7 9 9 9 9 6 7 9 8

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Util. (%)
     - Setup WNS, WC
     - Setup WNS, BC
     - Hold WNS, WC
     - Hold WNS, BC
     - DRC
     - Nets without wire
     - Wire (um)
     - Run (s)
   * - ``maint``
     - 3,746
     - 0
     - 525
     - 13.0
     - +955.2
     - +1,314.5
     - +83.0
     - +39.4
     - 0
     - 0
     - 15,680
     - 4,533

Setup and hold TNS are 0 at both corners; verdict ``pass`` (no violation, no unrouted net, no
negative slack, goal met). Cells exclude the physical-only cells (tap, fill, decap).

- ``mem_mgr``, with the new floorplan (20%, 5 um halo; ``make BUILD=build/pnr pnr
  PNR_UNITS=mem_mgr NUM_CORES=2 PNR_TIMEOUT=1500``, started 06:11 UTC when the machine's load
  had fallen to about 10, with a time-out chosen to fit the time available): core 9,717 um2;
  1,506 pins on 4,132 positions; the macro placer 1 min 59 s (13 macros, 1,328 um2, 5,602 um2
  with their halos); placement 2 min 44 s, clock-tree synthesis 35 s; global routing 3 min 21 s
  (9 min 2 s in the first run), of which pin access 144 s and the router 14 s: 10.66% of the
  resources used (M2 14.9%, M3 18.6%, M4 7.4%, M5 9.8%), no overflow, 93,763 um, no antenna
  violation; the flow's worst slack +730.7 ps setup, +22.8 ps hold after global routing. The
  detailed router's pin access took 1 min 54 s, and its first pass had 412 violations at 70%
  at 06:32 UTC and 628 at 80% at 06:34, when the time-out stopped the run (status 124 after
  1,500 s; the target failed, as it must). No routed block, no
  table row; the floorplan removed the first run's slow global routing, and whether detailed
  routing now finishes within ``PNR_TIMEOUT`` is not shown.

Why the routing takes so long. The logs of ``maint`` show no congestion: global routing used
4.35% of the routing resources (M2 11.2%, M3 7.3%, M6 and M7 none) with no overflow on any
layer, and the global router itself ran 4 s of its stage's 6 min 49 s; 290 s of that stage
went to pin access. The detailed router spent 6 min on pin access again (205 unique instance
patterns; CPU 2 min 48 s) and its first pass took 24 min 28 s of wall time for 14 min 10 s of
CPU (two threads at about 30% of a core each on the loaded machine; 2.3 GB, peak 2.7 GB),
leaving 447 violations (219 of them M2 end-of-line keep-out, 52 M2 rechecks, 34 M2 end-of-line,
30 M2 shorts, 28 M1 spacing); the first repair pass walked the whole block again and took as
long, the later passes a minute. So the time is the router's own work at a fraction of a core,
not congestion, and the first ``mem_mgr`` run (below, load 30 to 54, 13 macros whose 150-pin
edges add pin-access and escape work) stopped after 55 minutes of detailed routing with 930
violations in its first repair iteration. Its log was not kept, so how many of those were at
the macro edges is not known. What the configuration changes for ``mem_mgr``: a core of twice
the area (20%) and a 5 um halo (``MACRO_PLACE_HALO``, 2 um before), giving each macro's pin
edge room for its escapes and the pins a longer die edge; its run with them (above) was
stopped in the detailed router's first pass, so the effect on detailed routing is not measured.
``PNR_TIMEOUT`` (7,200 s per unit) stays: on an unloaded machine the flow's CPU times above
fit it.

Previous release, one run: ``make BUILD=build/pnr pnr PNR_UNITS=mem_mgr NUM_CORES=3``, started
2026-12-19 22:55 UTC on the RTL of commit ``f3917f2``, on the 8-core machine shared with seven
other jobs (load average 30 to 54, memory full). The memory-side manager went through synthesis
(3,699 cells, 13 ``fakeregfile_32x46`` macros), floorplan (41% utilisation), macro placement,
the power grid of ``syn/pnr/pdn.tcl`` (no power-grid error), placement, clock-tree synthesis
and global routing, and was in the detailed router (its first repair iteration, 930 violations
left at 30% of it) when the target's time-out (``PNR_TIMEOUT``, 7,200 s of flow per unit)
stopped it; the target reported the unit as failed (status 124). Stage times: synthesis 26 s,
floorplan 21 s, macro placement 2 min 56 s, global placement 2 min 27 s, resizing 1 min 3 s,
detailed placement 1 min 22 s, clock-tree synthesis 1 min 12 s, global routing 9 min 2 s,
detailed routing 55 minutes until the time-out.

The flow's own timing at the intermediate stages (worst over both corners, the flow's
parasitics estimates; not the table's figures, which are read from the routed block):

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Stage (``mem_mgr``, Controller)
     - Setup WNS (ps)
     - Setup TNS (ps)
     - Hold WNS (ps)
     - Hold TNS (ps)
   * - global placement
     - +918.0
     - 0
     - +26.0
     - 0
   * - clock-tree synthesis
     - +679.1
     - 0
     - +22.6
     - 0
   * - global routing (5_1_grt)
     - +658.7
     - 0
     - +26.7
     - 0

Global routing found no antenna violation in that run.

Not run in this release: the prefetcher, the register block and the crossbar, and ``mem_mgr``
to the end (no time after the ``maint`` runs on the shared machine, one layout at a time). Whether their routed blocks meet the setup goal (+200 ps at ``WC``) and hold at ``BC``
is not known.

Gate level
----------

``make gatesim`` (``syn/pnr/pnr.mk``, outside CI) checks the synthesized netlist of the whole
top level ``axl_l2c`` in the Controller configuration, the smallest shipped one, in two runs:

- ``gatesim-test``: one top-level test (``GL_TEST``, default ``smoke``, seed ``GL_SEED`` 1) of
  the class-based testbench in Verilator 5.052, on the netlist with the platform's
  standard-cell models (``verilog/stdcell/*RVT*.v`` and ``empty.v`` of the platform; Verilator
  runs their primitive tables) and the behavioural macro models of ``rtl/common/asap7``. The
  testbench top is ``dv/gl/axl_gl_tb_top.sv``: that of ``dv/tb/axl_tb_top.sv`` with the
  netlist, which has no parameters and no RTL hierarchy, in place of the RTL: the protocol
  checkers are bound to the netlist with the Controller's parameters
  (``dv/gl/axl_gl_bind.sv``), the bank monitors are not bound, and storage error injection,
  which flips RAM bits through the RTL hierarchy, is refused with an error. Tests that need the
  monitors or the injection do not run on the netlist. Its verdict is that of
  ``dv/scripts/run_test.sh`` (exit status, ``TEST PASSED``, no error line).
- ``gatesim-xreset``: the reset check in Icarus Verilog 13 (four-state, ``-g2012``), with the
  platform's ``*RVT*.v`` cell models and ``empty.v``, and the four-state macro models of
  ``dv/gl/x/`` in place of the two-state ones (a macro word starts X, as a RAM's content does at
  power-up). ``dv/gl/axl_gl_xreset_tb.sv``: every flop starts X; both resets are low from time
  zero with both clocks running for 40 core cycles; every valid and ready input is low and
  every other input (IDs, addresses, data, attributes, APB address and data) is X for the whole
  run. After the resets rise, every control output (the subordinate ports' AWREADY, WREADY,
  BVALID, ARREADY and RVALID, the manager port's AWVALID, WVALID, BREADY, ARVALID and RREADY,
  PREADY and both interrupts) must be 0 or 1 at every rising core clock edge for 2,000 cycles.
- ``gatesim-xreset-bug``: the same check on a copy of the netlist with the reset of one flop
  removed (``dv/gl/xreset_bug.py``); it passes only when the check fails and names the output
  that flop drives (``test_bugs.rst``, "Gate level").

The netlist is that of the stock flow's synthesis step with ``syn/top/controller.mk`` (the
settings of ``make synth``: slang front end, hierarchy kept, ``OPENROAD_CLKGATE``: the clock
gates are the platform's ``ICGx1``), written to ``$(BUILD)/gl/synth``; ``GL_NETLIST`` names
another one (that of ``make synth``, for instance). Nothing of it is committed.

Where X is checked: Verilator is two-state (``$isunknown`` is always 0 there),
so the ``AXL_ASSERT_KNOWN`` assertions of the RTL and the scoreboard's unknown-byte branches
never fire in ``make test``, nor in ``gatesim-test``, which runs Verilator too. The only
four-state run is ``gatesim-xreset``, and it checks the control outputs after reset with no
traffic; it does not run the RTL's assertions (Icarus runs no concurrent assertions; the
netlist has none), nor any traffic, nor the data outputs.

Results at gate level
~~~~~~~~~~~~~~~~~~~~~

This version (RTL of commit ``fb0e79e``), on the netlist of the ``make synth
SYNTH_TOPS=controller`` run of section "Results of this version, Controller"
(``GL_NETLIST=<dir>/synth/top/controller/work/results/asap7/axl_l2c_controller/base/1_2_yosys.v``):
``make BUILD=<dir> gatesim-xreset GL_NETLIST=<that netlist>`` passed (``XRESET PASSED: 18
control outputs known in each of 2000 cycles after reset``, Icarus run 273 s), and ``make
gatesim-xreset-bug`` on it reported ``CAUGHT: s_axi_bvalid_o[0] unknown after reset``.
``gatesim-test`` was not run on this netlist.

Runs of 2026-12-20, on the RTL of commit ``036b452``, on the shared machine (load average about
30), each on the netlist of ``make BUILD=build/pnr synth SYNTH_TOPS=controller`` (the same flow
configuration as the make rule's own synthesis, ``syn/top/controller.mk``;
``GL_NETLIST=build/pnr/synth/top/controller/work/results/asap7/axl_l2c_controller/base/1_2_yosys.v``):

- ``make BUILD=build/pnr gatesim-xreset GL_NETLIST=<that netlist>``: passed, ``XRESET PASSED:
  18 control outputs known in each of 2000 cycles after reset``, Icarus run 577 s. Icarus's
  only build messages are ``sorry: ifnone with an edge-sensitive path is not supported`` on
  the flops' specify blocks, which carry no delay here;
- ``make BUILD=build/pnr gatesim-xreset-bug GL_NETLIST=<that netlist>``: the same check on a
  copy of the netlist with the reset of port 0's B valid flop removed failed as it must
  (``s_axi_bvalid_o[0]`` unknown in all 2,000 cycles; ``test_bugs.rst``, "Gate level");
- ``make BUILD=build/pnr gatesim-test GL_NETLIST=<that netlist> NUM_CORES=2``: no result. The
  Verilator step finished (5,184 s of wall time on the loaded machine, 2,075 s of CPU on two
  threads, 6.2 GB; 42.5 MB of sources in 417 modules into 510.7 MB of C++ in 732 files), and
  the rule then reported ``build failed``: it ran Verilator without its C++ step (the rule had
  never run before, and ``-MAKEFLAGS`` only reaches Verilator's own ``--build``). The rule now
  runs the two steps as two targets (``Vaxl_gl_tb_top.mk``, then the binary through Verilator's
  makefile at ``-O0``), so a finished Verilator step is kept; the C++ step of those 510.7 MB has
  not been run, and no test has run on the netlist.

The previous release's run (RTL of commit ``f3917f2``) had passed ``gatesim-xreset`` on its own
netlist and had not run ``gatesim-test``.

Reproducing
-----------

From the repository root, with the OpenROAD flow in ``$FLOW_HOME``::

   make synth                             # whole top: Controller, then Gateway
   make synth SYNTH_TOPS=controller       # one configuration
   make synth-units                       # every unit, into $(BUILD)/synth/
   make synth-units SYNTH_UNITS=bank      # one unit
   syn/synth_unit.sh -o build/me -j 2 bank xbar
   syn/synth_unit.sh -t -o build/me bank xbar   # the table of a finished run
   syn/synth_unit.sh -k -d syn/top -o build/me/top controller  # timing and tables again on
                                                               # a finished synthesis

   make pnr                               # layout of the Controller units that fit
   make pnr PNR_UNITS=regs NUM_CORES=3    # one unit
   make pnr-table                         # the table of the units already laid out
   make gatesim                           # Controller netlist: one test, X reset check
   make gatesim-xreset GL_NETLIST=path/to/1_2_yosys.v   # on another netlist
   make gatesim-xreset-bug GL_NETLIST=path/to/1_2_yosys.v   # the check on a deliberate bug

``NUM_CORES`` (default 2) sets the flow's threads, ``SYNTH_JOBS`` (default 2) the units run at
the same time, ``SYNTH_TIMEOUT`` (default 2,400 s; 21,600 s in ``make synth``) the limit of
one synthesis, ``STA_TIMEOUT`` (default 1,200 s; 7,200 s in ``make synth``) that of one
OpenSTA or statistics run. Neither ``make synth`` nor ``make synth-units`` is part of CI. ``make pnr`` runs
the flow with ``NUM_CORES`` threads (default 3 there), ``make gatesim`` its synthesis and the
Verilator build with ``NUM_CORES`` (default 2); neither is part of CI.
