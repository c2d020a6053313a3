Axial-L2C deliberate test bugs
==============================

The verification environment has to show that it fails when the design is wrong. The
deliberate test bugs below are one-line faults in the RTL (one in the driver of ``sw/``),
each with the test that must fail on it, and one-line faults of the scoreboard itself, each with
the test whose checks must catch it (the checks that fail when they should: a checker that
cannot fail is a defect). They are deliberate test bugs applied only to a copy of the sources
under the build folder, never a switch, define or parameter in the product or the testbench:
the sources are never edited.

.. contents::
   :local:

Table and script
----------------

``dv/mutants/test_bugs.tsv`` holds one row per bug, tab separated: identifier, file, the exact
old line, the new line, the test that must catch it (name, configuration, seed) and one sentence
on what the fault breaks. ``dv/scripts/test_bugs.sh [OUT [ID...]]`` (``OUT`` defaults to
``build/test_bugs``) does, for each row:

1. runs the row's test on the unmodified baseline copy that the mutant table shares
   (``dv/scripts/row_base.sh``; ``BASE_DIR``, default ``OUT/../row_base/``: one build per
   configuration and one run per configuration, test and seed for both tables, even when
   ``make ci`` runs them side by side); the row is not run when that test fails there;
2. copies ``rtl/``, ``dv/``, ``sw/``, ``syn/``, ``lint/``, ``Makefile`` and ``cfg.mk`` to
   ``OUT/<id>/`` and replaces the old line by the new line in the copy; the old text must occur
   exactly once as a whole line, otherwise the row is reported as not run;
3. builds the testbench of the row's configuration in the copy (the Makefile's own rule) and
   runs the test with ``dv/scripts/run_test.sh``;
4. reports ``CAUGHT`` only when the test failed through a checker or assertion (an ``%Error``
   line), a scoreboard mismatch, the test's own checks (``TEST FAILED``) or its cycle watchdog,
   naming which. A build error, a wall-clock time-out or a failure without any of these (a
   crash) is not a kill and is reported as such.

It prints one line per bug and exits non-zero when a bug is not caught or could not be run.
The baselines and then the rows run side by side: ``JOBS`` (default 2; ``make test-bugs`` gives
half of the Makefile's ``JOBS``, ``TEST_BUG_JOBS``) rows at a time, each build taking its
compile jobs from the job server of the make it runs under (two without one), without coverage,
with C++ at ``-O0`` and through one compiler cache, which the baseline's build fills for the
rows' unchanged C++; each row runs only its named test. ``TEST_TIMEOUT`` (default 900 s) is the wall-clock limit of a run.

Bugs
----

.. list-table::
   :header-rows: 1
   :widths: 16 26 30 28

   * - Identifier
     - Line changed
     - Fault
     - Test
   * - ``hit_data_bit``
     - ``rtl/bank/axl_bank.sv``, S5 response of a read hit: ``rdata = d_base`` becomes
       ``d_base ^ LineBits'(1)``
     - a flipped data bit on the read-hit path: bit 0 of every line returned by a hit is
       inverted
     - smoke, smoke point, seed 1
   * - ``drop_wstrb``
     - ``rtl/fe/axl_fe_wr_asm.sv``, beat strobes of the write assembly: ``w_strb_i & lanes``
       becomes ``w_strb_i & lanes & ~(BeatBytes'(1))``
     - a dropped write strobe: byte lane 0 of every W beat is never written
     - smoke, smoke point, seed 1
   * - ``drop_wstrb_merge``
     - ``rtl/bank/axl_bank.sv``, S5 merge of a write hit: the strobes become
       ``s5_op_q.req.wstrb & ~(LineBytes'(1))``
     - a dropped write strobe in the bank: byte 0 of a line keeps its old value on a write hit
     - random, smoke point, seed 1
   * - ``wrong_rid``
     - ``rtl/fe/axl_fe_rob_rgen.sv``, metadata of beats read from the reorder buffer's line
       storage: ``id: gen_q.id`` becomes ``id: gen_q.id ^ 1'b1``
     - a wrong RID: those R beats carry another ID
     - smoke, smoke point, seed 1
   * - ``skip_writeback``
     - ``rtl/bank/axl_bank_ctl.sv``, allocation decode: ``r.wb_push = victim_dirty`` becomes
       ``r.wb_push = 1'b0``
     - a skipped write-back: a dirty victim chosen by a miss is dropped instead of being
       pushed into the write-back buffer
     - smoke, smoke point, seed 1
   * - ``reorder_same_id``
     - ``rtl/fe/axl_fe_rob.sv``, per-ID order: ``head[s] = !pred_valid_q[s]`` becomes
       ``head[s] = 1'b1``
     - a reordered response within an ID: a younger read of an ID may return before an older
       one
     - random, smoke point, seed 1
   * - ``b_order_same_id``
     - ``rtl/fe/axl_fe_wr_resp.sv``, same-ID dependency of a new write entry:
       ``alloc_oh[e] ? same_id : ...`` becomes ``alloc_oh[e] ? '0 : ...``
     - B responses swapped within one ID: a write's B may leave before the B of an older write
       of the same ID
     - id_order, smoke point, seed 1
   * - ``mshr_match_alias``
     - ``rtl/mshr/axl_mshr.sv``, MSHR lookup: ``line_q[e] == lk_line_i`` becomes a compare of
       the set-index bits only
     - an MSHR match against an entry that holds another line of the same set
     - mshr_reuse, smoke point, seed 1
   * - ``mshr_match_stale``
     - ``rtl/mshr/axl_mshr.sv``, MSHR lookup: ``valid_q[e] &&`` is dropped
     - a stale MSHR match: a miss matches a free entry that still holds its line
     - mshr_reuse, smoke point, seed 1
   * - ``poison_install_clear``
     - ``rtl/mshr/axl_mshr.sv``, poison of an install: the full-line term
       ``full_q[inst_idx]`` becomes ``|pmask_q[inst_idx]``
     - any write merged into the MSHR clears the poison of the line at the install, not only a
       full-line write (the one poison rule of ``architecture.rst``)
     - poison_merge, smoke point, seed 1
   * - ``poison_wr_hit_clear``
     - ``rtl/bank/axl_bank_s5.sv``, poison of a write hit's line:
       ``s5_merged_poison = base_poison_i & ~{...full_line}`` becomes ``s5_merged_poison = '0``
     - every write hit clears the poison of its whole line, not only a full-line write
     - poison_partial, smoke point, seed 1
   * - ``maint_one_line_empty``
     - ``rtl/maint/axl_maint.sv``, range decode: ``cmd_i.line_hi < cmd_i.line_lo`` becomes
       ``cmd_i.line_hi <= cmd_i.line_lo``
     - a one-line maintenance range is treated as empty and issues no line request
     - maint_line, smoke point, seed 1
   * - ``sb_last_beat``
     - ``dv/env/axl_scoreboard.svh``, beat loop of the read check: ``i < beats`` becomes
       ``i + 1 < beats``
     - the scoreboard skips the last R beat of every burst (response and data); the per-burst
       beat count and the run's R beat tally must report it
     - smoke, smoke point, seed 1
   * - ``sb_rresp_beat0``
     - ``dv/env/axl_scoreboard.svh``, RRESP compare of the read check: ``if (... !== exp)``
       becomes ``if (i == 0 && ... !== exp)``
     - the scoreboard compares the response of beat 0 only; the self-test's wrong codes on the
       later beats must go unflagged and fail it
     - selftest, smoke point, seed 1
   * - ``sb_last_lane``
     - ``dv/env/axl_scoreboard.svh``, byte compare of the read check: ``!byte_ok(...)`` becomes
       ``l + 1 < bus && !byte_ok(...)``
     - the scoreboard never compares the highest byte lane of a beat; the self-test's
       corruption of that lane must go unflagged and fail it
     - selftest, smoke point, seed 1
   * - ``pf_forced_off``
     - ``rtl/pf/axl_pf.sv``, enable register: ``enable_q <= csr_i.pf_enable`` becomes
       ``enable_q <= 1'b0``
     - the prefetcher never issues a prefetch; the prefetch figure misses its target, which it
       met in the last release (``dv/tests/perf_release.tsv``)
     - perf_prefetch, Gateway, seed 1
   * - ``poison_line_wide``
     - ``rtl/fe/axl_fe_pkg.sv``, poison of a beat: ``poison[lo_word] || poison[hi_word]``
       becomes ``... || (|poison)``
     - a read beat answers SLVERR when any word of its line is poisoned; ``inj_random`` must
       reject the SLVERR on the words no injection reached
     - inj_random, smoke point, seed 1
   * - ``driver_byte_write``
     - ``sw/axl_l2c.c``, the driver's register write: the one 32-bit store becomes four byte
       stores, low byte first (what a packed register struct made the compiler emit)
     - byte writes reach the APB: PSLVERR on every byte with ``PADDR[1:0]`` not zero, and a
       command register keeps its other bytes
     - sw_driver, Controller, seed 1

What was run
------------

Rows added in release 1.0, run on the integrated RTL of this release with ``JOBS=2
dv/scripts/test_bugs.sh OUT sb_last_beat sb_rresp_beat0 sb_last_lane poison_line_wide
driver_byte_write poison_install_clear poison_wr_hit_clear pf_forced_off``, the unmodified copy
taken before the poison tests were rewritten for the one poison rule: ``sb_last_beat``,
``sb_rresp_beat0``, ``sb_last_lane``, ``poison_line_wide`` and ``poison_install_clear`` caught by
scoreboard mismatches, ``driver_byte_write`` by scoreboard mismatches of ``sw_driver``
(Controller), ``pf_forced_off`` by the performance verdict of ``perf_prefetch`` (Gateway);
``poison_wr_hit_clear`` not run, since that copy's ``poison_partial`` still checked the rule
before the one poison rule and failed unmodified. The rewritten ``poison_partial`` passes on the
RTL (Controller, smoke point and Gateway).

``poison_wr_hit_clear`` on the final tree of this release (the one poison rule, the rewritten
``poison_partial``): ``JOBS=1 dv/scripts/test_bugs.sh build/<b>/test_bugs poison_wr_hit_clear
poison_line_wide``. The unmodified copy passed ``poison_partial`` and ``inj_random`` (smoke
point, seed 1). ``poison_wr_hit_clear`` was caught: the first read after a 1-byte write hit to
the poisoned word answered OKAY where SLVERR is due (scoreboard mismatch ``beat 1 RRESP 0,
expected 2`` at cycle 728, and the test's own check ``word 1 after a 1-byte write: line
002700000: SLVERR on words 00000000, expected 00000010``; 20 mismatches and 48 failed checks in
the run).
In the same run ``poison_line_wide`` (``inj_random``, smoke point, seed 1) was caught again
after the scoreboard's change to explaining all SLVERR answers at once: 19 mismatches, the first
``beat 0 RRESP 2, expected 0`` at cycle 4646 (a beat next to a poisoned word); the one
double-bit injection of the run explained 3 answers on its one word ("2 deliberate test bugs, 2
caught", 1,943 s with one build at a time on the shared machine).

``dv/scripts/test_bugs.sh build/testbugs/final`` ran every row (13 minutes, two Verilator build
jobs), each against an unmodified copy that passed the same test first. That run predates the
current RTL of the bank and the front end, and the script has not been run on the current RTL.
Every bug was caught on the RTL of that run:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bug
     - Result
   * - ``hit_data_bit``
     - caught: scoreboard mismatch on the first read hit (port 0), then the test's own checks
   * - ``drop_wstrb``
     - caught: scoreboard mismatch on the read-back of the first full-line write
   * - ``drop_wstrb_merge``
     - caught: scoreboard mismatch on a read after a write hit (random test)
   * - ``wrong_rid``
     - caught: the port agent's R check ("R with ID ... and no read of that ID outstanding")
   * - ``skip_writeback``
     - caught: scoreboard mismatch on the read of an evicted line (the DRAM model has the old
       bytes), then the test's own checks
   * - ``reorder_same_id``
     - caught: the reorder buffer's own assertion ``a_in_order_per_id`` stops the run first; run
       again with ``+verilator+error+limit+1000``, the AXI protocol checkers on the ports
       (``r_no_read``, ``r_last_missing``, ``r_last_wrong_beat``) and the port agent report it
       too, so the testbench catches it without the RTL assertion

On the current RTL the old line of ``hit_data_bit`` does not occur in ``rtl/bank/axl_bank.sv``
(the statement is formatted ``rspq_data.rdata  = d_base;``, with two spaces), so the script
reports that row as not run until its old line in ``dv/mutants/test_bugs.tsv`` matches the
source again; the other five old lines each occur exactly once as a whole line.

The six rows from ``b_order_same_id`` on were run on the current RTL with
``JOBS=3 dv/scripts/test_bugs.sh build/test_bugs b_order_same_id mshr_match_alias
mshr_match_stale poison_partial_clear poison_wr_hit_clear maint_one_line_empty``: the unmodified
copy passed ``id_order``, ``mshr_reuse``, ``poison_partial`` and ``maint_line`` (smoke point,
seed 1), and every bug was caught ("6 deliberate test bugs, 6 caught"):

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bug
     - Result
   * - ``b_order_same_id``
     - caught: scoreboard mismatch ``BRESP 2, expected 0`` on the write-allocate miss of each
       port and ID (its B is paired with the SLVERR of the younger illegal write), then the
       test's own checks
   * - ``mshr_match_alias``
     - caught by the design's assertion ``a_wait_bounded`` (``axl_bank_wait``): a miss merged
       into the entry of another line of its set waits without end; no scoreboard mismatch comes
       before it, and the run's cycle watchdog (2,000,000 cycles) would end it otherwise
   * - ``mshr_match_stale``
     - caught by the design's assertion ``a_hit_not_in_mshr`` (``axl_bank_ctl``) at the first
       read of a line whose free entry still holds it
   * - ``poison_partial_clear`` (the row before the one poison rule; replaced by
       ``poison_install_clear``, whose line it no longer had)
     - caught: the test's own check (``word 1 after a 1-byte write: SLVERR on words 00000000,
       expected 00000010``) and scoreboard mismatches on the read of the poisoned word
   * - ``poison_wr_hit_clear`` (its line before the one poison rule)
     - caught: as ``poison_partial_clear``, at the first write hit to the poisoned line
   * - ``maint_one_line_empty``
     - caught: the test's DRAM check after the first one-line clean (``64 DRAM bytes differ from
       the model``), then scoreboard mismatches on reads after the one-line clean and
       invalidate (the line stayed in the cache while its DRAM content changed)

Not run: the Gateway and Controller configurations (each row names the smoke point, whose
testbench builds in a few minutes and has every line changed); other seeds.

The five rows from ``sb_last_beat`` on (the checks added with them) have not been run to the
end: ``dv/scripts/test_bugs.sh`` on ``sb_last_beat``, ``sb_rresp_beat0``, ``sb_last_lane`` and
``poison_line_wide`` was stopped while building its unmodified smoke-point copy on the
overloaded machine, and ``pf_forced_off`` (two Gateway builds) was not started. Until they run,
the new checks are shown failing only where the test plan says ("Runs of the stronger checks":
the self-test's corruption cases, the race gate on a copy of the known-issues list).

Gate level
----------

The four-state reset check of the synthesized netlist (``make gatesim-xreset``,
``synthesis.rst``, "Gate level") has its own deliberate test bug, since the netlist is not a
source file that ``dv/scripts/test_bugs.sh`` copies: ``make gatesim-xreset-bug`` (outside CI,
``syn/pnr/pnr.mk``) runs ``dv/gl/xreset_bug.py``, which writes a copy of the netlist
(``GL_NETLIST``, by default that of the gate-level synthesis) to
``$(BUILD)/gl/xreset_bug/netlist.v`` with the asynchronous reset of one flop tied inactive
(``RESETN`` to ``1'b1``), then runs the same Icarus check on the copy. The flop is named by two
regular expressions, ``GL_XBUG_MODULE`` and ``GL_XBUG_INST``; the script fails, and the bug is
not applied, when they match no flop, more than one, or a cell without ``RESETN``. The target
passes (``CAUGHT``) only when the check on the copy fails and names ``GL_XBUG_OUTPUT`` among
the outputs unknown after reset; a build failure, a time-out or a run without a verdict fails
the target. The netlist itself is never changed.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Bug (defaults)
     - Flop changed
     - Must be caught as
   * - ``xreset_bvalid``
     - the B valid register of port 0's write response table (``axl_fe_wr_resp``'s
       ``b_valid_q``; the flow names the flop ``b_valid_o$_DFFE_PN0P_`` after the output it
       drives, in module ``axl_fe_wr_resp$axl_l2c.gen_port[0].u_fe.u_wr_resp``): its reset
       removed, so it holds X while no write completes and BREADY is low
     - ``s_axi_bvalid_o[0]`` unknown after reset

Run: ``make BUILD=build/pnr gatesim-xreset-bug GL_NETLIST=<the netlist of make synth>``
(``build/pnr/synth/top/controller/work/results/asap7/axl_l2c_controller/base/1_2_yosys.v``,
``make synth SYNTH_TOPS=controller`` on the RTL of commit ``036b452``), 2026-12-20: the copy
differs from the netlist in that one line (``.RESETN(rst_ni)`` to ``.RESETN(1'b1)``); Icarus
run 827 s on the loaded machine; ``unknown after reset: s_axi_bvalid_o[0] in 2000 of 2000
cycles, first in cycle 0``, ``XRESET FAILED: 1 of 18 control outputs unknown after reset``,
``gatesim-xreset-bug: CAUGHT: s_axi_bvalid_o[0] unknown after reset``, exit status 0. Just
before it, ``make gatesim-xreset`` on the unmodified netlist passed (``XRESET PASSED: 18 control
outputs known in each of 2000 cycles after reset``, Icarus run 577 s). Not run: other flops
(one row only), a flop whose D input is a function of reset state alone (such a flop becomes
known in the first clock of reset and is not caught by this check; the check finds only state
that holds X without traffic).
