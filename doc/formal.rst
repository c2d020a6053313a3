Formal proofs of the common cells
=================================

SymbiYosys proves four control cells of ``rtl/common/`` against their contract in
``doc/common_cells.rst``: the FIFO, the spill register, the round-robin arbiter and the
QoS-scaled weighted round-robin arbiter ``axl_qos_wrr_arb`` (the crossbar's per-bank arbiter, whose rule is also in
``doc/xbar.rst``, "QoS and bandwidth share"). Every proved property is also a concurrent
assertion that Verilator checks in a random simulation. The properties were written from the
contract, not from the RTL of the cells; only the name of the credit register that
``p_credit_match`` reads, and the lines that the deliberate faults change, were taken from the
RTL.

A plain credit-based weighted round-robin arbiter, ``axl_wrr_arb``, which no unit
instantiated, was removed with its unit test, its proofs, its random bench and its two
deliberate faults; the results below that name it are of runs before the removal.

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Content
   * - ``dv/formal/axl_fv.svh``
     - property macros: ``AXL_FV_ASSERT``, ``AXL_FV_ASSUME`` and ``AXL_FV_COVER`` are immediate
       statements in an ``always_comb`` block when ``FORMAL`` is defined and concurrent ones
       (``AXL_ASSERT``, ``AXL_ASSUME``, ``cover property``) otherwise; ``AXL_FV_SETUP`` assumes
       reset in the first cycle of a proof
   * - ``dv/formal/axl_<cell>_prop.sv``
     - property wrapper of one cell: instantiates the cell, passes its ports through, holds a
       reference model written from the contract, the properties (``p_*``), assumptions
       (``m_*``) and cover points (``c_*``)
   * - ``dv/formal/axl_<cell>.sby``
     - SymbiYosys tasks of one cell: one proof task per parameter set (``mode prove``, engine
       ``abc pdr``) and one cover task (``mode cover``, engine ``smtbmc yices``)
   * - ``dv/formal/axl_<cell>_prop.f``
     - the ``read_slang`` sources and options of one cell's tasks
   * - ``dv/formal/tb_axl_formal.sv``, ``dv/formal/tb_axl_<cell>_prop.sv``
     - random simulation: one bench per wrapper instance, the top with clock, resets and verdict
   * - ``dv/formal/faults.list``
     - deliberate test faults, each applied to a copy of a cell to show that its proof or path
       check can fail
   * - ``dv/scripts/formal.sh``
     - runs all of the above; outputs under ``$BUILD/formal/``

How it runs
-----------

``dv/scripts/formal.sh`` from the repository root (``BUILD`` defaults to ``build``;
``FORMAL_JOBS``, default 2, runs in parallel; ``FORMAL_TIMEOUT``, default 300 s, limits each
SymbiYosys run):

1. every task of every ``dv/formal/*.sby`` runs in ``$BUILD/formal/proof/<cell>_<task>/`` and
   must end with status ``PASS`` (for a cover task: every cover point reached within the
   depth); ``FAIL``, ``UNKNOWN``, ``ERROR``, a time-out or a missing status file fails the
   check;
2. the path check: Yosys reads ``axl_spill_reg`` and ``axl_fifo`` with ``FallThrough = 0``
   (``read_slang -D SYNTHESIS``, ``proc``) and ``select -assert-none i:* %coe* o:* %i`` must
   find no input port that reaches an output port through combinational cells only;
3. every line of ``dv/formal/faults.list`` is applied to a copy of its cell in
   ``$BUILD/formal/fault/<name>/`` and its proof task or path check must fail; a fault whose
   old text is not on exactly one line of the cell, or whose run passes, ends ``ERROR`` or
   times out, fails the check;
4. ``tb_axl_formal`` is built with Verilator (``--assert -Wall``, warnings fatal) beside the
   proofs and run with seeds 1 and 2 through ``dv/scripts/run_test.sh``, which needs exit
   status 0, a ``TEST PASSED`` line and no error line.

The script prints one line per check and fails if any check fails. The ``.sby`` files name
their sources relative to ``dv/formal/``; the script runs SymbiYosys from there.

Method
------

Proof setup
  ``read_slang`` with ``-D FORMAL -D AXL_ASSERT_OFF`` (from ``axl_<cell>_prop.f``) and the
  task's parameters, then ``prep``. ``AXL_ASSERT_OFF`` removes the
  cells' own concurrent assertions, which SymbiYosys cannot read (``|=>``); the cells are read
  unchanged. SymbiYosys turns the asynchronous resets into synchronous ones with
  ``async2sync``. The first cycle is assumed to be in reset; reset is free in every later cycle,
  so the proofs include a reset in the middle of traffic. Properties apply outside reset. All
  other inputs are free unless an assumption below constrains them. The FIFO task adds
  ``memory_map`` so that a counterexample of ``abc pdr`` maps back to a trace.

Engine
  ``abc pdr`` (property-directed reachability) proves a property for every reachable state
  with no depth bound, so no induction depth has to be chosen. ``smtbmc yices`` k-induction is
  not used: tried at depth 12 on ``axl_fifo d3_reg`` and ``axl_rr_arb n5``, the base case passed
  and the induction step failed (status ``UNKNOWN``) on ``p_order`` and ``p_gnt_order``. An
  unreachable state in which the cell's storage or priority mask disagrees with the model
  persists for any number of idle cycles, so induction would need invariants over the cells'
  internal state, which the contract does not give.

Two-cycle properties
  A property over two cycles (output stability) is a concurrent assertion with ``|=>`` in
  simulation; for the proof it is one expression over registers of the previous cycle that the
  wrapper keeps under ``FORMAL``.

Tracked word
  For data integrity the wrapper tracks one word: the payload of a push in a cycle in which the
  free input ``track_i`` is high while no word is tracked. The model counts the entries ahead of
  it; when it reaches the head, the popped payload must equal it. Because the proof may choose
  any push, this covers no loss, no duplication and order for every word. In simulation
  ``track_i`` is random and the benches also check every popped word against a queue.

Cover points
  Most properties have the form "not (condition and wrong outcome)". Each wrapper names the
  conditions that matter as cover points (``c_*``): the tracked word popped from a full FIFO
  or spill register, a flush of a full FIFO, a stalled full output, a word passing through an
  empty fall-through FIFO, a push and pop of a full fall-through FIFO, each round-robin
  requester granted at the end of its longest wait, a weighted-arbiter advance in a reload
  cycle, a grant decided by QoS against a requester with credit, a credit counter at the
  largest weight, and a requester granted at the end of the starvation bound; for the QoS-scaled
  arbiter a grant at a reload that scales a count by a nonzero class, a counter at
  ``MaxCredit``, a stalled grant with unchanged inputs, and a requester granted after exactly
  ``2 (N - 1) MaxCredit`` advances to others. The cover task
  must reach all of them, so these properties do not hold only because their condition cannot
  occur.

Reference models
  The arbiter wrappers compute the expected grant independently: a loop over the requesters in
  circular order after the last requester granted with ``advance_i`` (after reset none, so
  requester 0 comes first), not the cells' prefix masks. The weighted arbiter's model keeps its
  own credit counters from the contract (reset to zero; reload from ``weight_i``, 0 read as 1,
  in a cycle in which no requesting requester holds credit; one credit off the granted
  requester per ``advance_i``) and the weights of the last reload. The QoS-scaled arbiter's
  model reloads ``max(1, weight_i) << qos_i[QosW-1 -: ClassW]`` for a requesting requester and
  ``max(1, weight_i)`` for one that does not. Both models read "no requesting requester holds
  credit" as a reload only while some request is pending (a cycle without requests changes no
  count), since the contract ties the reload to not idling with a request pending.

Parameter sets
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Cell
     - Proof tasks (``.sby``)
     - Also simulated (``tb_axl_formal``)
   * - ``axl_fifo``
     - ``d1_reg``, ``d1_ft``, ``d3_reg``, ``d3_ft`` (Width 4, Depth 1 and 3), ``d4_reg``,
       ``d4_ft`` (Width 8, Depth 4); ``_reg`` ``FallThrough = 0``, ``_ft`` ``FallThrough = 1``;
       cover ``cover_d3_reg``, ``cover_d3_ft`` (depth 12)
     - Width 8, Depth 1, 3, 4 and 7, both output modes
   * - ``axl_spill_reg``
     - ``w1``, ``w8`` (Width 1 and 8); cover ``cover_w8`` (depth 10)
     - Width 1 and 8
   * - ``axl_rr_arb``
     - ``n2``, ``n5``, ``n8`` (N 2, 5, 8); cover ``cover_n5`` (depth 12)
     - N 2, 5, 8
   * - ``axl_qos_wrr_arb``
     - ``n2`` (N 2, WeightW 1, QosW 1, ClassW 1), ``n2_c2`` (N 2, WeightW 1, QosW 2, ClassW 2),
       ``n3`` (N 3, WeightW 1, QosW 2, ClassW 1), ``n3_w2`` (N 3, WeightW 2, QosW 2, ClassW 1),
       ``n4`` (N 4, WeightW 1, QosW 2, ClassW 1), each with every property; cover ``cover_n3``
       (depth 20)
     - N 3, WeightW 1, QosW 2, ClassW 1; N 4, WeightW 2, QosW 2, ClassW 1; N 6, WeightW 4,
       QosW 4, ClassW 2 (the crossbar's arbiter on Gateway); all properties

Properties and their concurrent assertions
------------------------------------------

Each ``p_*`` below is proved under its label and, through ``AXL_FV_ASSERT``, is also a
concurrent assertion of the same name in the wrapper, run by ``tb_axl_formal``. The last column
names the cell's own concurrent assertion (from its ``a_*`` section, also active in
``tb_axl_formal`` and in the cell's unit test) that states the same or part of the property;
"none" means only the wrapper checks it.

``axl_fifo``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 54 28

   * - Property
     - Statement
     - Cell assertion
   * - ``p_count``
     - ``count_o`` equals the model's count (push adds one, pop takes one, ``flush_i`` clears)
     - none (``a_count_empty`` relates the count to the pointers)
   * - ``p_count_bound``
     - ``count_o`` never above ``Depth`` (only where its width can encode more, as in the cell)
     - ``a_count_bound``
   * - ``p_no_overflow``
     - no push while full; with ``FallThrough`` a full FIFO may take a push in the cycle it is
       popped
     - ``a_push_full``
   * - ``p_no_underflow``
     - no pop while empty; with ``FallThrough`` only the word passing through
     - ``a_pop_empty``
   * - ``p_in_ready``
     - ``in_ready_o`` low only when full
     - none
   * - ``p_out_valid``
     - ``out_valid_o`` exactly when an entry is held, or with ``FallThrough`` when
       ``in_valid_i`` is high
     - none
   * - ``p_order``
     - the tracked word leaves at the head with its payload (no loss, duplication, reorder)
     - none
   * - ``p_order_bypass``
     - a word pushed and popped in one cycle of an empty FIFO carries its payload
     - none
   * - ``p_out_stable``
     - an output not taken stays valid with a stable payload, except across ``flush_i``
     - ``a_out_stable``

Assumption ``m_in_stable`` (``FallThrough = 1`` proofs only, where the input reaches the
output): a push not taken stays valid with a stable payload, the contract's handshake rule. In
simulation it is checked as an assertion of the bench's source for both output modes. A pop in
a cycle with ``flush_i`` is not compared, since the contract says a flush drops it.

``axl_spill_reg``
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 54 28

   * - Property
     - Statement
     - Cell assertion
   * - ``p_no_overflow``
     - no push while both entries are held
     - none (``a_b_without_a`` is on the entries)
   * - ``p_no_underflow``
     - no pop while no entry is held
     - none
   * - ``p_in_ready``
     - ``in_ready_o`` low exactly when both entries are held (full throughput)
     - none
   * - ``p_out_valid``
     - ``out_valid_o`` exactly when an entry is held (one cycle from input to output)
     - none
   * - ``p_order``
     - the tracked word leaves at the head with its payload
     - none
   * - ``p_out_stable``
     - an output not taken stays valid with a stable payload
     - ``a_out_stable``

No assumption: the properties hold for any input sequence. The path check adds the contract's
"cuts every combinational path between its sides": no input port reaches an output port
through combinational cells (for ``axl_fifo`` with ``FallThrough = 0`` likewise: "no path from
``in_*`` to ``out_*``", and ``in_ready_o`` depends on state only). The path check has no
counterpart in ``tb_axl_formal``; the cells' unit tests probe it by changing inputs within a
cycle and checking that the outputs keep their values.

``axl_rr_arb``
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 54 28

   * - Property
     - Statement
     - Cell assertion
   * - ``p_gnt_onehot``
     - at most one grant
     - ``a_gnt_onehot``
   * - ``p_gnt_req``
     - no grant without a request
     - ``a_gnt_no_req``
   * - ``p_gnt_valid``
     - ``gnt_valid_o`` equals both "any request" and "any grant"
     - ``a_gnt_valid`` (the second half)
   * - ``p_gnt_idx``
     - ``gnt_idx_o`` names the granted requester
     - ``a_gnt_idx``
   * - ``p_gnt_order``
     - the grant is the first requester after the last one granted with ``advance_i``, in
       circular order; an advance without a grant changes nothing
     - none
   * - ``gen_fair[i].p_fair``
     - a requester that holds its request is granted within ``N`` advances
     - none

No assumption: ``advance_i`` is free in the proofs, also without a grant. The benches raise it
only with a grant, since the cell's ``a_advance_no_gnt`` flags the other case as a protocol
error.

``axl_qos_wrr_arb``
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Property
     - Statement
     - Cell assertion
   * - ``p_gnt_onehot``
     - at most one grant
     - ``a_gnt_onehot``
   * - ``p_gnt_req``
     - no grant to a requester that does not request
     - none (implied by ``a_gnt_not_eligible``)
   * - ``p_no_idle``
     - ``gnt_valid_o`` equals both "any request" and "any grant": a grant whenever a request is
       pending, none without one
     - ``a_no_idle`` (the first half)
   * - ``p_gnt_idx``
     - ``gnt_idx_o`` names the granted requester
     - ``a_gnt_idx`` of the inner ``axl_rr_arb``
   * - ``p_gnt_credit``
     - a grant goes to a requester with credit (model), or every count reloads in that cycle
     - ``a_gnt_no_credit`` (on the cell's own counters)
   * - ``p_gnt_qos``
     - no eligible requester has a higher ``qos_i`` (all ``QosW`` bits) than the granted one
     - none
   * - ``p_gnt_order``
     - the grant is the first member of the highest-QoS eligible set after the last requester
       granted with ``advance_i`` (ties go round-robin)
     - none
   * - ``p_gnt_hold``
     - a grant not used (``advance_i`` low) is the same in the next cycle when ``req_i``,
       ``qos_i`` and ``weight_i`` are unchanged: the contract's "combinational grant; credits
       and the mask update on ``advance_i``" (a reload without an advance does not move the
       grant), on which the crossbar relies while a bank's request register is full
     - none
   * - ``p_credit_match``
     - the cell's counters (``u_dut.credit_q``) equal the model's: reload to
       ``max(1, w) << class``, class 0 for a requester without a request, one credit per
       advance
     - none
   * - ``gen_bound[i].p_credit_bound``
     - each counter is at most the count of the last reload
     - none
   * - ``gen_bound[i].p_credit_max``
     - each counter is at most ``MaxCredit = (2^WeightW - 1) << (2^ClassW - 1)``
     - ``a_credit_bound``
   * - ``gen_starve.gen_fair[i].p_no_starve``
     - a requester that holds its request is granted within the contract's
       ``StarveBound = 2 (N - 1) MaxCredit + N`` advances: at most ``StarveBound - 1`` go to
       others
     - ``a_starve_bound``
   * - ``gen_starve.gen_fair[i].p_no_starve_tight``
     - the same with at most ``2 (N - 1) MaxCredit`` advances to others (the contract's own
       argument: the others' credits of the round under way, then of one new round)
     - none

Sizes of the starvation proofs (``MaxCredit``, the contract's bound, the tight bound):
``n2`` 2, 6, 4; ``n2_c2`` 8, 18, 16; ``n3`` 2, 11, 8; ``n3_w2`` 6, 27, 24; ``n4`` 2, 16, 12.
The cover point ``gen_starve.c_starve_tight`` reaches a grant after exactly ``2 (N - 1)
MaxCredit`` advances to others at ``n3`` (step 11), so the tight bound cannot be lowered there
and the contract's bound has a slack of ``N`` (see also "Results"). No assumption: ``weight_i``,
``qos_i`` and ``advance_i`` are free and may change in any cycle (also in the middle of a round, and
``advance_i`` also without a grant).

Deliberate test faults
----------------------

Each line of ``dv/formal/faults.list`` is applied by the script to a copy of the cell; the copy
replaces the cell in one task or path check, which must then fail. Results of the last run
(the property is the first one ``abc pdr`` reports, the step the length of its trace):

.. list-table::
   :header-rows: 1
   :widths: 14 42 16 28

   * - Name
     - Change in the copy
     - Task
     - Failing property
   * - ``fifo_wrap``
     - write pointer does not wrap at ``Depth``
     - ``axl_fifo d3_reg``
     - ``p_order``, step 5
   * - ``fifo_bypass``
     - a word passed through an empty fall-through FIFO is also stored
     - ``axl_fifo d3_ft``
     - ``p_count``, ``p_out_valid``, step 2
   * - ``spill_b_load``
     - the skid entry loads on every input transfer
     - ``axl_spill_reg w8``
     - ``p_in_ready``, step 2
   * - ``rr_mask``
     - the priority mask keeps the granted requester
     - ``axl_rr_arb n5``
     - ``p_gnt_order``, step 2
   * - ``qos_class_req``
     - a requester that does not request also gets its class at a reload
     - ``axl_qos_wrr_arb n3``
     - ``p_credit_match``, ``p_credit_bound``, step 2
   * - ``qos_shift``
     - the reload count is not shifted by the class
     - ``axl_qos_wrr_arb n3``
     - ``p_credit_match``, step 2
   * - ``qos_spend``
     - an advance takes no credit
     - ``axl_qos_wrr_arb n3``
     - ``p_credit_match``, step 2
   * - ``qos_cmp``
     - the QoS compare is inverted
     - ``axl_qos_wrr_arb n3``
     - ``p_gnt_qos``, ``p_gnt_order``, step 1
   * - ``qos_reload``
     - the reload waits until no requester at all holds credit
     - ``axl_qos_wrr_arb n3``
     - ``p_no_idle``, ``p_gnt_order``, step 2
   * - ``qos_hold``
     - the round-robin mask moves in every cycle, not only on ``advance_i``
     - ``axl_qos_wrr_arb n3``
     - ``p_gnt_hold``, ``p_gnt_order``, step 2
   * - ``spill_comb``
     - ``in_ready_o`` also high when ``out_ready_i`` is
     - path check ``axl_spill_reg``
     - path ``out_ready_i`` to ``in_ready_o``
   * - ``fifo_comb``
     - ``in_ready_o`` of the registered FIFO also high when ``out_ready_i`` is
     - path check ``axl_fifo``
     - path ``out_ready_i`` to ``in_ready_o``

The concurrent assertions were shown to fail the same way once, outside the script: with
``fifo_wrap`` and ``rr_mask`` applied to a copy of ``rtl/common/`` and ``tb_axl_formal`` built
on it (seed 1, error limit raised), ``p_order``, ``p_out_stable``, the benches' queue check,
``gen_fair[i].p_fair`` and ``p_gnt_order`` fired, as did the cells' ``a_count_empty`` and
``a_out_stable``.

Results
-------

Runs before ``axl_wrr_arb`` was removed (its tasks, faults and random benches included). After
the removal ``make formal`` has not been run on this tree.

One run of ``make BUILD=build/formal2 formal`` (``FORMAL_JOBS=2``) on the shared 8-core machine
(load average 25 to 34): 21 proof tasks and 6 cover tasks ``PASS``, both path checks pass, the 14
deliberate faults fail as required, the random simulation ``PASS`` with seeds 1 and 2; 45 of 45
checks in 249 s (a second run of the same tree, after comment edits only: 45 of 45 in 170 s). The
``axl_qos_wrr_arb`` tasks took 5 s (``n2``), 19 s (``n2_c2``), 20 s (``n3``), 40 s (``n4``) and 69 s
(``n3_w2``); its cover task reached every cover point, the tight starvation bound at step 11. In the
simulation the least served requester of each ``axl_qos_wrr_arb`` bench was granted at least 2,187
times, and at least 231 advances fell in a reload cycle that scaled a count by a nonzero class.

Checked by hand outside the script: with ``p_no_starve_tight``'s bound lowered by one in a copy
of the wrapper, ``n2``, ``n3`` and ``n3_w2`` fail on it (traces of 6, 10 and 26 steps), so the
tight bound ``2 (N - 1) MaxCredit`` is reached at those sizes. With ``qos_hold`` and with
``qos_shift`` applied to a copy of ``rtl/common/`` and ``tb_axl_formal`` built on it (seed 1,
error limit raised), the concurrent assertions fired in the ``axl_qos_wrr_arb`` benches:
``p_gnt_hold``, ``p_gnt_order``, ``p_gnt_qos``, ``p_gnt_credit``, ``p_credit_match`` and
``p_credit_bound`` (and the inner round-robin arbiter's ``a_advance_no_gnt``) for
``qos_hold``; ``p_credit_match``, ``p_credit_bound``, ``p_gnt_credit``, ``p_gnt_order`` and
``p_gnt_qos`` for ``qos_shift``. With the default error limit the run stops at the first
failure; ``dv/scripts/run_test.sh`` fails a run on any error line.

Earlier run, before ``axl_qos_wrr_arb`` was added:

One run of ``BUILD=build/formal/run7 dv/scripts/formal.sh`` (``FORMAL_JOBS=2``) on the shared
8-core machine (load average about 13): 23 proof tasks and 5 cover tasks ``PASS``, both path
checks pass, the 8 deliberate faults fail as required, the random simulation ``PASS`` with
seeds 1 and 2; 33 of 33 checks in 61 s. The longest tasks are ``axl_wrr_arb n6`` (20 s), ``n4``
(18 s) and ``n6_w1`` (16 s); times vary with the machine's load. The Verilator build runs
beside the proofs. In the simulation each bench exercised its checks at least 2,000 times
(tracked words compared, or grants of the least served requester) and reached its corner case
(full FIFO offered a word, both spill entries held, a requester at the starvation bound, an
advance in a reload cycle).

Not covered
-----------

- ``axl_qos_wrr_arb`` at the crossbar's size (N 6 on Gateway, 4-bit weights and QoS, 2-bit
  class, 7-bit counters), and at any size with 4-bit QoS or more than four requesters, is
  simulated only. Runs by hand outside the script, without the starvation counters: N 6 with
  WeightW 4, QosW 4, ClassW 2 had not finished after 8 minutes, N 6 with WeightW 2 and N 4
  with WeightW 4 (both QosW 4, ClassW 2) not after 4 minutes, N 6 with WeightW 1 (QosW 4,
  ClassW 2) not after 5 minutes; N 3, WeightW 1, QosW 2, ClassW 2
  with the starvation bound (MaxCredit 8, bound 35) passed in about 280 s, too close to the
  script's time limit (all on the shared machine at a load average near 30). The proved sizes
  include a 2-bit class only at N 2.
- Larger FIFOs (Depth 7 and the units' depths) are simulated only.
- ``p_credit_match``, ``p_credit_bound`` (and ``p_credit_max`` of ``axl_qos_wrr_arb``) read
  the cell's internal counter ``credit_q`` by hierarchical name; renaming that register breaks
  the proof's elaboration (which then fails the check).
- Credit counters of the design outside the common cells: the crossbar's credits are those of
  its ``axl_qos_wrr_arb`` instances (covered above at the reduced sizes). ``rtl/common/`` has
  no separate credit-counter cell to prove. The maintenance engine's credit counter of
  free request slots is embedded in ``axl_maint``, the whole engine in one module, and the port
  front end's R output credit in ``axl_fe_rob``; neither is proved.
- The other common cells (encoders, SECDED, synchronizers, CDC handshake, RAM and clock-gate
  wrappers) have no proof.
