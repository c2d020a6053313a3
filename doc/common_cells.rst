Common cells
============

The cells in ``rtl/common/`` are written once and shared by the units; no unit writes its own
FIFO, arbiter, encoder, synchronizer or RAM. One cell, ``axl_wrr_arb``, is a library cell that no
unit of the design instantiates (below). The port lists below are the contract between the
cells and the units. Every cell has the header, the assertion section and the naming of the house
style (``clk_i``, ``rst_ni`` active-low asynchronous reset, ``_i``/``_o`` ports, ``_d``/``_q``
registers). Cells with state reset their control state; payload storage is not reset and is
written only under an enable.

Valid/ready handshake rule used throughout: a transfer happens in a cycle in which both
``valid`` and ``ready`` are high; a valid that is not accepted stays high with a stable payload;
``valid`` never depends combinationally on ``ready`` of the same interface.

.. list-table:: Cells
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Function and ports
   * - ``axl_fifo``
     - Synchronous FIFO. Parameters ``Width``, ``Depth`` (1 or more, any value, not only powers of
       two), ``FallThrough`` (0: output registered, one cycle from push to pop; 1: an empty FIFO
       passes the input through in the same cycle). Ports ``clk_i``, ``rst_ni``, ``flush_i``
       (synchronous clear), ``in_valid_i``, ``in_ready_o``, ``in_data_i[Width]``,
       ``out_valid_o``, ``out_ready_i``, ``out_data_o[Width]``, ``count_o`` (entries held, width
       ``$clog2(Depth+1)``). ``in_ready_o`` is low only when full; a full FIFO accepts no push in
       the cycle it is popped unless ``FallThrough`` is set. Assertions: no push when full, no
       pop when empty, count within bounds, handshake stability on the output.
   * - ``axl_spill_reg``
     - Two-entry skid buffer that cuts every combinational path between its sides (valid, ready
       and data) at full throughput. Parameter ``Width``. Ports ``clk_i``, ``rst_ni``,
       ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``out_valid_o``, ``out_ready_i``,
       ``out_data_o``. ``in_ready_o`` and ``out_valid_o`` come from flops.
   * - ``axl_rr_arb``
     - Round-robin arbiter. Parameter ``N`` (1 or more). Ports ``clk_i``, ``rst_ni``,
       ``req_i[N]``, ``advance_i`` (the grant was used this cycle: move the priority pointer past
       the granted requester), ``gnt_o[N]`` (one-hot, combinational from ``req_i`` and the
       pointer), ``gnt_idx_o`` (width ``$clog2(N)``, at least 1), ``gnt_valid_o``. Starvation
       free: a requester that holds ``req_i`` is granted within ``N`` advances.
   * - ``axl_wrr_arb``
     - Credit-based weighted round-robin arbiter honouring QoS. A library cell kept with its unit
       test and its SymbiYosys proofs (formal document); no unit of the design instantiates it
       (the crossbar uses ``axl_qos_wrr_arb``). Parameters ``N``, ``WeightW``
       (credit width), ``QosW`` (4 for AxQOS). Ports ``clk_i``, ``rst_ni``, ``req_i[N]``,
       ``qos_i[N][QosW]``, ``weight_i[N][WeightW]`` (credits granted per round, 0 treated as 1),
       ``advance_i``, ``gnt_o[N]``, ``gnt_idx_o``, ``gnt_valid_o``. Rule: among requesters that
       still hold credit, the highest ``qos_i`` wins and ties go round-robin; an ``advance_i``
       takes one credit from the granted requester; when no requesting requester holds credit,
       every credit reloads from ``weight_i`` in that same cycle, so the arbiter never idles
       while a request is pending. A requester is therefore served at least ``weight_i`` times
       per round whatever the QoS of the others: QoS orders service within a round and cannot
       starve a requester.
   * - ``axl_qos_wrr_arb``
     - Credit-based weighted round-robin arbiter whose credits per round scale with a QoS
       class (the crossbar's per-bank arbiter). Parameters ``N``, ``WeightW``, ``QosW``,
       ``ClassW`` (QoS bits of the class, default 2). Ports as ``axl_wrr_arb``. Rule: at a
       reload each count becomes ``max(1, weight_i) << qos_i[QosW-1 -: ClassW]`` (class 0 for a
       requester that does not request); otherwise as ``axl_wrr_arb``. Under saturation
       requester ``i`` gets ``credits_i / sum(credits_j)`` of the grants; a requester that
       holds ``req_i`` is granted within ``2 (N - 1) MaxCredit + N`` advances, ``MaxCredit =
       (2^WeightW - 1) << (2^ClassW - 1)``.
   * - ``axl_prio_enc``
     - Priority encoder, lowest index first. Parameter ``N``. Ports ``in_i[N]``, ``idx_o``,
       ``valid_o``. Combinational.
   * - ``axl_onehot_enc``
     - One-hot to binary. Parameter ``N``. Ports ``onehot_i[N]``, ``idx_o``. Asserts that the
       input is one-hot or zero (the assertion takes ``clk_i`` and ``rst_ni`` ports, which exist
       for that purpose only).
   * - ``axl_lzc``
     - Leading- or trailing-zero count. Parameters ``Width``, ``Trailing`` (1: count from bit 0).
       Ports ``in_i[Width]``, ``cnt_o`` (width ``$clog2(Width)``, at least 1), ``empty_o`` (input
       is zero). Combinational, logarithmic depth.
   * - ``axl_secded_enc``
     - SECDED (extended Hamming) encoder. Parameter ``DataW``; the check width ``EccW`` is the
       package function ``axl_pkg::secded_ecc_w(DataW)`` (8 for 64 data bits, giving the (72,64)
       code). Ports ``data_i[DataW]``, ``ecc_o[EccW]``. Combinational.
   * - ``axl_secded_dec``
     - SECDED decoder and corrector for the same code. Parameter ``DataW``. Ports
       ``data_i[DataW]``, ``ecc_i[EccW]``, ``data_o[DataW]`` (corrected), ``syndrome_o[EccW]``,
       ``err_corr_o`` (single-bit error, corrected, in data or check bits), ``err_uncorr_o``
       (double-bit error detected). Combinational; the bank registers its inputs and outputs so
       that the decode fits one 2 ns stage.
   * - ``axl_sync``
     - Multi-flop synchronizer for a level signal. Parameters ``Width``, ``Stages`` (2 or more),
       ``ResetValue``. Ports ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``. Technology wrapper: the
       only place where a bit crosses between clock domains.
   * - ``axl_rst_sync``
     - Reset synchronizer: asynchronous assertion, synchronous deassertion after ``Stages``
       (default 2) rising edges. Ports ``clk_i``, ``rst_ni``, ``rst_no``.
   * - ``axl_cdc_handshake``
     - Four-phase request/acknowledge crossing of a payload. Parameter ``Width``. Source side
       ``src_clk_i``, ``src_rst_ni``, ``src_valid_i``, ``src_ready_o``, ``src_data_i``;
       destination side ``dst_clk_i``, ``dst_rst_ni``, ``dst_valid_o``, ``dst_ready_i``,
       ``dst_data_o``. The payload is held stable in a source register while the request toggles
       through ``axl_sync``; one transfer in flight at a time. Used by the register block for the
       APB request and its response (two instances, one per direction).
   * - ``axl_ram_1p``
     - Single-port synchronous RAM wrapper. Parameters ``Width``, ``Depth``. Ports ``clk_i``,
       ``req_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``. Read data is valid the cycle
       after a read request and holds until the next request (no write-through: a write leaves
       ``rdata_o`` unchanged). No write mask, because the ASAP7 macros have none. The behavioural
       model fills its array with random values at time zero in simulation unless
       ``+axl_ram_zero`` is given; nothing may rely on the content of an unwritten word. With
       ``AXL_ASAP7`` defined, arrays over 4,096 bits map onto the platform's fakeram macros
       (tiled in width and depth).
   * - ``axl_ram_2p``
     - One write port and one read port, same clock. Parameters ``Width``, ``Depth``. Ports
       ``clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``, ``re_i``, ``raddr_i``, ``rdata_o``. A read
       of the address being written in the same cycle returns the old data. With ``AXL_ASAP7``
       defined, arrays over 4,096 bits map onto the platform's one-read-one-write fakeregfile
       macros (tiled in width and depth).
   * - ``axl_clk_gate``
     - Clock gate wrapper (latch-based in the behavioural model, kept as a black box in
       Yosys elaboration). Ports ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``.

Implementation notes
--------------------

These notes describe the implementation in ``rtl/common/`` (file list ``rtl/common/common.f``;
the ASAP7 macro tiling and the macros' black-box modules are in ``rtl/common/asap7/``, file list
``rtl/common/asap7/asap7.f``, needed only with ``AXL_ASAP7``). Gate-level depths were taken from
a generic Yosys mapping onto two-input gates (``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX; ltp``) and
are an indication, not a timing sign-off. Every concurrent assertion is named ``a_*``; parameter
checks are ``gen_chk_*`` blocks.

``axl_fifo``
  Flop storage with read and write pointers that wrap at ``Depth`` by compare (no modulo) and a
  separate count register; ``full`` and ``empty`` are compares of the count. With
  ``FallThrough = 0`` ``out_data_o`` is a read mux on the storage flops and there is no path from
  ``in_*`` to ``out_*``. With ``FallThrough = 1`` an empty FIFO drives ``in_data_i`` to the output,
  and a bypassed entry popped in the same cycle is never written. ``flush_i`` clears pointers and
  count at the next edge and drops a push or pop of the same cycle. Deep FIFOs belong on
  ``axl_ram_2p``. Assertions: ``a_count_bound`` (only where the count register can exceed
  ``Depth``), ``a_push_full``, ``a_pop_empty``, ``a_count_empty`` (count and pointers agree),
  ``a_out_stable`` (output handshake stability, except across a flush), ``a_known_ctrl``.

``axl_spill_reg``
  Output entry A drives the output; skid entry B takes the one payload that arrives while A
  stalls; ``in_ready_o = !b_full``, ``out_valid_o = a_full``. One cycle from input to output; full
  throughput. Assertions: ``a_b_without_a`` (B is never full while A is empty), ``a_out_stable``,
  ``a_known_ctrl``.

``axl_rr_arb``
  Priority mask of the requesters above the last advanced grant; grant is the lowest masked
  request, else the lowest request. Both searches are Kogge-Stone prefix ORs, the index a
  balanced OR tree: 15 two-input levels at ``N = 8``. The mask resets to zero (requester 0
  first). ``advance_i`` without a grant leaves the mask unchanged. Assertions: ``a_gnt_onehot``,
  ``a_gnt_no_req``, ``a_gnt_valid``, ``a_gnt_idx``, ``a_advance_no_gnt``, ``a_known_gnt``.

``axl_wrr_arb``
  Credit counters reset to zero, so the first request reloads them. The highest-QoS set is a
  pairwise compare matrix (``N*(N-1)`` ``QosW``-bit compares, then an AND over ``N``), followed by
  an ``axl_rr_arb`` over that set, whose mask moves on every ``advance_i``. A requester that does
  not request keeps its credits until the next reload. About 28 two-input levels at ``N = 8``
  (24 at ``N = 6``). Assertions: ``a_gnt_onehot``, ``a_gnt_not_eligible``, ``a_no_idle``
  (``gnt_valid_o`` equals ``|req_i``), ``a_advance_no_gnt``, ``a_gnt_no_credit``,
  ``a_known_gnt``.

``axl_qos_wrr_arb``
  As ``axl_wrr_arb``, with credit counters of ``WeightW + 2^ClassW - 1`` bits (7 at the
  crossbar's 4-bit weights and 2-bit class) and the reload value shifted by the class; the shift
  sits beside the reload decision. Assertions: those of ``axl_wrr_arb``, ``a_starve_bound`` (the
  advances a requesting requester waits, counted per requester, stay within the bound above),
  ``a_credit_bound``; cover point ``c_class_reload``. SymbiYosys proves its contract, the
  starvation bound included, at small parameters (formal document, section
  ``axl_qos_wrr_arb``).

``axl_prio_enc``, ``axl_onehot_enc``, ``axl_lzc``
  Prefix OR plus balanced OR trees, no ripple chains. ``axl_prio_enc`` gives ``idx_o = 0`` when
  no bit is set. ``axl_lzc`` gives ``cnt_o = 0`` when the input is zero (``empty_o`` high), so a
  count of ``Width`` is never encoded. ``axl_onehot_enc`` gives 0 for a zero input and asserts
  ``a_onehot_in``; with ``AXL_ASSERT_OFF`` its ``clk_i`` and ``rst_ni`` have no load.

``axl_secded_enc``, ``axl_secded_dec``
  Extended Hamming code. Codeword positions ``1 .. DataW+EccW-1``; check bit ``k`` (below
  ``EccW-1``) at position ``2^k``, data bits at the other positions in ascending order; check bit
  ``k`` is the parity of the data bits whose position has bit ``k`` set; the last check bit is the
  overall parity of data and check bits, computed directly from the data bits whose position has
  an even number of ones. The decoder recomputes the check bits through an ``axl_secded_enc``
  instance, so both cells use one definition. ``syndrome_o = {overall parity error, Hamming
  syndrome}``; 8 bits for 64 data bits, which fits the error log record. A syndrome with odd
  parity that names no position (three or more bit errors) sets ``err_uncorr_o``, not
  ``err_corr_o``. Depth: encoder 6 two-input levels, decoder 13, at 64 data bits. Assertions:
  parameter checks only (no clock).

``axl_sync``, ``axl_rst_sync``
  Plain flop chains with asynchronous reset. The first flop of a synchronizer chain is
  ``sync_q[0]`` in ``axl_sync`` instances, for timing exceptions. Assertions: ``a_known_q``;
  ``a_reset_passes`` (``rst_no`` low whenever ``rst_ni`` is low, checked also during reset) and
  ``a_known_rst``.

``axl_cdc_handshake``
  Four-phase: ``req`` and ``ack`` are levels, each through a two-stage ``axl_sync``. The
  destination captures when it sees ``req`` high, ``ack`` low and its output register free or
  being read, and raises ``ack`` in the same edge. With two-stage synchronizers ``dst_valid_o``
  rises three destination edges after the first destination edge that follows the source
  transfer, and a new transfer starts roughly every six source plus six destination cycles. The
  payload bus from the source register to the destination register is not synchronized and needs
  a max-delay constraint below one destination clock period in the SDC. Both sides must be reset
  together. Assertions: ``a_src_stable`` (input handshake rule), ``a_src_payload_held``,
  ``a_src_known``, ``a_dst_stable``, ``a_dst_known``, each on its own clock and reset.

``axl_ram_1p``, ``axl_ram_2p``
  Behavioural model: an unpacked array written in a plain ``always`` block (the simulation-only
  fill in an ``initial`` block also writes it, which ``always_ff`` forbids) and a registered read
  that updates only on a read. The fill uses ``$urandom`` per 32-bit slice; ``+axl_ram_zero``
  zero-fills. An out-of-range address is not checked (the cells have no reset, so such a check
  would fire on random state before the units' reset); the model drops such a write. Assertions:
  ``a_known_req`` / ``a_known_wr`` / ``a_known_rd`` (address known when a request is known to be
  high).

  With ``AXL_ASAP7``, ``axl_ram_1p`` arrays over 4,096 bits go to ``axl_ram_1p_asap7``, which
  tiles them onto one macro type chosen at elaboration for the least footprint (LEF area plus a
  2 um halo): ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_2048x39``,
  ``fakeram7_256x32`` or ``fakeram7_256x34``. Examples: 576 x 256 takes three
  ``fakeram7_256x256``, 72 x 3000 four ``fakeram7_2048x39``, 34 x 256 one ``fakeram7_256x34``,
  136 x 64 one ``fakeram7_64x256``. Only the row of macros that holds the address is enabled; the
  row of the last read selects the output, so read data holds until the next read if the macro
  keeps ``rd_out`` while it is not read. The macro modules in ``rtl/common/asap7/`` are
  ``(* blackbox *)`` modules under ``SYNTHESIS`` (the layout flow also black-boxes every cell of
  ``ADDITIONAL_LIBS``) and hold ``axl_fakeram_model`` in simulation.

  ``axl_ram_1p`` parameter ``RegCtl`` (default 0): with 1, ``req_i``, ``we_i`` and ``addr_i`` are
  registered inside the wrapper, so the caller presents them one cycle before the access;
  ``wdata_i`` belongs to the access cycle and ``rdata_o`` is valid the cycle after it. On ASAP7
  each macro column has its own address and write-enable register and a chip-enable register
  per macro, under a ``keep`` attribute (Yosys would merge the identical copies otherwise), plus
  one copy of the request, write enable and row for the output select. These registers load
  every cycle and have no reset: a caller that holds ``req_i`` low in reset clears them at the
  first edge. The flop form of ``axl_ram_1p`` builds each word and the read data as an
  ``axl_cg_reg`` in synthesis (a write clocks only its word); simulation keeps the behavioural
  array, which testbenches reach as ``u_ram.gen_flops.mem``, with the same load conditions.

  With ``AXL_ASAP7``, ``axl_ram_2p`` arrays over 4,096 bits go to ``axl_ram_2p_asap7``, which
  tiles them onto one of the platform's one-read-one-write macros chosen at elaboration for the
  least footprint (LEF area plus a 2 um halo: 210, 396 and 465 um2): ``fakeregfile_32x46``,
  ``fakeregfile_64x64`` or ``fakeregfile_128x64``. Examples (Width x Depth): 256 x 32 takes six
  ``fakeregfile_32x46`` (276 bits, of which 20 are zero pad); 39 x 256 two ``fakeregfile_128x64``
  (one column, two rows); 64 x 100 one ``fakeregfile_128x64``. A write
  enables only the macro row of its address, a read only the row of its address; the row of
  the last read selects the output, so read data holds until the next read if the macro keeps
  ``rdata_out`` while it is not read. Both macro clocks (``rclk``, ``wclk``) are ``clk_i``; the
  per-bit write mask ``wmask_in`` is all ones (the wrapper has no mask); write data is
  zero-padded to whole macros. The behavioural model ``axl_fakeregfile_model`` holds the
  assumptions that the platform's views leave open (its Liberty and LEF files give pins and
  timing, no function, and the flow's own Verilog model of these macros has the pins of the
  single-port macros, not those of the LEF): active-high ``ren_in``, ``wen_in`` and
  ``wmask_in``, read data held while not read, and the old word for a read of the word being
  written at the same edge. The one user on macros, the reorder buffer, never reads a slot in
  the cycle its line is written, so it does not depend on the last assumption. The flop array
  of the behavioural ``axl_ram_2p`` is declared at module scope (``u_ram.mem``), where the
  testbench's error injection writes it; with a macro it is unused and synthesis drops it.

  Arrays of the shipped configurations with ``AXL_ASAP7`` (widths from the units' parameters):

  .. list-table::
     :header-rows: 1
     :widths: 34 33 33

     * - ``axl_ram_2p`` array
       - Gateway and Controller
       - Macros
     * - reorder buffer line storage, two per port (``axl_fe_rob``), 256 bits x 32 slots
       - 8,192 bits each
       - six ``fakeregfile_32x46`` per array (276 bits: 20 pad), 12 per port; 48 on Gateway,
         24 on Controller
     * - tag array per way in the two-port build (``axl_bank_tag``)
       - built two-port only at or below 4,096 bits (its own rule), else on ``axl_ram_1p``
       - none: flops
     * - replacement state chunks (``axl_repl``)
       - at most 4,096 bits each (its own rule)
       - none: flops
     * - line assembly per bank and beat (``axl_mem_fill``), (MemDataW + MemDataW / 64) x
         NumMshr
       - 2,080 bits (Gateway), 260 bits (Controller)
       - none: flops

  The reorder buffer is thus the only two-port user on macros; its macro counts are those of
  the synthesized netlists of the Controller whole top and of the front end alone
  (``synthesis.rst``).

  Simulation of the macro mapping: ``make test`` builds without ``AXL_ASAP7`` and never runs
  the macro models. The RAM unit test ``tb_axl_ram`` was built by hand with
  ``+define+AXL_ASAP7`` and ``rtl/common/asap7/asap7.f`` (Verilator 5.052, 2026-12-19) and
  passed: its two-port 128 x 72 instance (Depth x Width) then runs on two
  ``fakeregfile_128x64`` side by side, 100 x 64 on one, and the single-port 128 x 72 on the
  fakeram tiling. A copy of the test with its third two-port instance changed to 256 x 46
  (two rows of ``fakeregfile_128x64``, so the depth tiling and the registered row select) also
  passed; the copy is not in the repository.

``axl_clk_gate``
  Simulation: latch on the low phase of ``clk_i``, ``clk_o = clk_i & latched (en_i | test_en_i)``.
  Under ``SYNTHESIS`` with ``AXL_ASAP7``: the flow's ``OPENROAD_CLKGATE`` cell (the flow maps it
  onto the platform's ICG only when ``OPENROAD_CLKGATE`` is defined in ``VERILOG_DEFINES``;
  otherwise that cell passes the clock through ungated). Under ``SYNTHESIS`` without
  ``AXL_ASAP7``: an empty ``(* blackbox *)`` module, so Yosys elaboration sees no latch.
  Assertion: ``a_gate_high_phase`` (sampled on the falling edge, vacuous while the latched enable
  is unknown).
