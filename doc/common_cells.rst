Common cells
============

The cells in ``rtl/common/`` are written once and shared by the units; no unit writes its own
FIFO, arbiter, encoder, synchronizer or RAM. The port lists below are the contract between the
cells and the units. Every cell has the header, the assertion section and the naming of the house
style (``clk_i``, ``rst_ni`` active-low asynchronous reset, ``_i``/``_o`` ports, ``_d``/``_q``
registers). Cells with state reset their control state; payload storage is not reset and is
written only under an enable. In ``axl_fifo``, ``axl_spill_reg`` and the flop form of
``axl_ram_2p`` that enable gates the storage's clock (``axl_cg_reg``, ``axl_clk_gate``) instead
of feeding a multiplexer per bit.

Test mode: every cell that holds a clock gate or a reset synchronizer (``axl_clk_gate`` through
its pin ``test_en_i``; ``axl_cg_reg``, ``axl_fifo``, ``axl_fifo_ram``, ``axl_spill_reg``,
``axl_ram_1p``, ``axl_ram_2p``, ``axl_ram_2p_be``, ``axl_rst_sync`` through a port
``test_mode_i``) takes the block's scan test mode. With ``test_mode_i = 1`` every clock gate
passes every clock edge and every reset synchronizer passes its input straight to its output;
with 0 the cells behave as described below. What changes, cell by cell, is specified in the
integration guide, "Test and DFT". ``test_mode_i`` is static (set before a test, never
synchronized) and 0 in functional operation.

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
       the cycle it is popped unless ``FallThrough`` is set. Each entry is a clock-gated register
       group. Assertions: no push when full, no pop when empty, count within bounds, at most one
       entry written per cycle, handshake stability on the output.
   * - ``axl_spill_reg``
     - Two-entry skid buffer that cuts every combinational path between its sides (valid, ready
       and data) at full throughput. Parameter ``Width``. Ports ``clk_i``, ``rst_ni``,
       ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``out_valid_o``, ``out_ready_i``,
       ``out_data_o``. ``in_ready_o`` and ``out_valid_o`` come from flops. Each entry's payload
       is a clock-gated register group.
   * - ``axl_rr_arb``
     - Round-robin arbiter. Parameter ``N`` (1 or more). Ports ``clk_i``, ``rst_ni``,
       ``req_i[N]``, ``advance_i`` (the grant was used this cycle: move the priority pointer past
       the granted requester), ``gnt_o[N]`` (one-hot, combinational from ``req_i`` and the
       pointer), ``gnt_idx_o`` (width ``$clog2(N)``, at least 1), ``gnt_valid_o``. Starvation
       free: a requester that holds ``req_i`` is granted within ``N`` advances.
   * - ``axl_qos_wrr_arb``
     - Credit-based weighted round-robin arbiter whose credits per round scale with a QoS
       class (the crossbar's per-bank arbiter). Parameters ``N``, ``WeightW`` (weight width),
       ``QosW`` (4 for AxQOS), ``ClassW`` (QoS bits of the class, default 2). Ports ``clk_i``,
       ``rst_ni``, ``req_i[N]``, ``qos_i[N][QosW]``, ``weight_i[N][WeightW]`` (base credits per
       round, 0 treated as 1), ``advance_i``, ``gnt_o[N]``, ``gnt_idx_o``, ``gnt_valid_o``.
       Rule: among requesters that still hold credit, the highest ``qos_i`` wins and ties go
       round-robin; an ``advance_i`` takes one credit from the granted requester; when no
       requesting requester holds credit, every count reloads in that same cycle, so the arbiter
       never idles while a request is pending: each count becomes ``max(1, weight_i) <<
       qos_i[QosW-1 -: ClassW]`` (class 0 for a requester that does not request). QoS orders
       service within a round and cannot starve a requester. Under saturation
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
       (default 2) rising edges. Ports ``clk_i``, ``rst_ni``, ``test_mode_i``, ``rst_no``.
       With ``test_mode_i`` high, ``rst_no = rst_ni`` (bypass for scan, no clock needed).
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
     - One write port and one read port, same clock. Parameters ``Width``, ``Depth``,
       ``FlopMaxBits`` (default 4,096, at most 4,096; 0 puts any array on macros). Ports
       ``clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``, ``re_i``, ``raddr_i``, ``rdata_o``. A read
       of the address being written in the same cycle returns the old data. With ``AXL_ASAP7``
       defined, arrays over ``FlopMaxBits`` bits map onto the platform's one-read-one-write
       fakeregfile macros (tiled in width and depth); the flop form gates the clock of each word
       and of the read data register. It is ``axl_ram_2p_be`` with every byte lane enabled
       (instance ``u_be``), so the flop model, the tiling and the simulation fill exist once.
   * - ``axl_ram_2p_be``
     - The two-port RAM with byte write enables: a write stores the byte lanes whose ``wbe_i``
       bit is set (the last lane holds ``Width`` mod 8 bits when ``Width`` is not a whole number
       of bytes). Parameters ``Width``, ``Depth``, ``FlopMaxBits`` (as ``axl_ram_2p``).
       Ports ``clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``, ``wbe_i``, ``re_i``, ``raddr_i``,
       ``rdata_o``; same latency and old-data rule. On macros the lane enables drive the
       fakeregfile macros' per-bit ``wmask_in``; the flop form gates the clock of each word (a
       write clocks only its word, whose flops load the enabled lanes) and of the read data
       register. Used by the MSHR line buffer and, with every lane enabled, by ``axl_ram_2p``.
   * - ``axl_clk_gate``
     - Clock gate wrapper (latch-based in the behavioural model, the platform's
       ``ICGx1_ASAP7_75t_R`` with ``AXL_ASAP7`` in synthesis, kept as a black box in plain
       Yosys elaboration). Ports ``clk_i``, ``en_i``, ``test_en_i`` (test enable: forces the
       clock on; the ICG's ``SE`` pin), ``clk_o``. Every user drives ``test_en_i`` from its
       ``test_mode_i``.
   * - ``axl_cg_reg``
     - Clock-gated register group for datapath storage with one common enable. Parameters
       ``Width``, ``MinGateW`` (default 4; narrower groups are enable flops). Ports ``clk_i``,
       ``en_i``, ``test_mode_i``, ``d_i[Width]``, ``q_o[Width]``. ``q_o`` takes ``d_i`` at a
       rising edge with ``en_i`` high and holds otherwise; in the gated form, with
       ``test_mode_i`` high, at every rising edge. No reset: never for control state.

Implementation notes
--------------------

These notes describe the implementation in ``rtl/common/`` (file list ``rtl/common/common.f``;
the ASAP7 macro tiling and the macros' black-box modules are in ``rtl/common/asap7/``, file list
``rtl/common/asap7/asap7.f``, needed only with ``AXL_ASAP7``). Gate-level depths were taken from
a generic Yosys mapping onto two-input gates (``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX; ltp``) and
are an indication, not a timing sign-off. Every concurrent assertion is named ``a_*``; parameter
checks are ``gen_chk_*`` blocks.

``axl_fifo``
  Storage of one ``axl_cg_reg`` group per entry, whose gate enable is the decoded write
  pointer and the push handshake (``entry_we``, at most one bit set), with read and write
  pointers that wrap at ``Depth`` by compare (no modulo) and a
  separate count register; ``full`` and ``empty`` are compares of the count. With
  ``FallThrough = 0`` ``out_data_o`` is a read mux on the storage flops and there is no path from
  ``in_*`` to ``out_*``. With ``FallThrough = 1`` an empty FIFO drives ``in_data_i`` to the output,
  and a bypassed entry popped in the same cycle is never written. ``flush_i`` clears pointers and
  count at the next edge and drops a push or pop of the same cycle. Deep FIFOs belong on
  ``axl_ram_2p``. Assertions: ``a_count_bound`` (only where the count register can exceed
  ``Depth``), ``a_push_full``, ``a_pop_empty``, ``a_entry_we_onehot``, ``a_count_empty`` (count
  and pointers agree),
  ``a_out_stable`` (output handshake stability, except across a flush), ``a_known_ctrl``.

``axl_spill_reg``
  Output entry A drives the output; skid entry B takes the one payload that arrives while A
  stalls; ``in_ready_o = !b_full``, ``out_valid_o = a_full``. One cycle from input to output; full
  throughput. A and B are ``axl_cg_reg`` groups enabled by their loads (A from B or from the
  input, B from the input while A stalls); only the two occupancy flags are reset. Assertions:
  ``a_b_without_a`` (B is never full while A is empty), ``a_load_both`` (A and B never load in
  one cycle), ``a_out_stable``, ``a_known_ctrl``.

``axl_rr_arb``
  Priority mask of the requesters above the last advanced grant; grant is the lowest masked
  request, else the lowest request. Both searches are Kogge-Stone prefix ORs, the index a
  balanced OR tree: 15 two-input levels at ``N = 8``. The mask resets to zero (requester 0
  first). ``advance_i`` without a grant leaves the mask unchanged. Assertions: ``a_gnt_onehot``,
  ``a_gnt_no_req``, ``a_gnt_valid``, ``a_gnt_idx``, ``a_advance_no_gnt``, ``a_known_gnt``.

``axl_qos_wrr_arb``
  Credit counters of ``WeightW + 2^ClassW - 1`` bits (7 at the crossbar's 4-bit weights and
  2-bit class) reset to zero, so the first request reloads them; the reload value is shifted by
  the class, and the shift sits beside the reload decision. The highest-QoS set is a pairwise
  compare matrix (``N*(N-1)`` ``QosW``-bit compares, then an AND over ``N``), followed by an
  ``axl_rr_arb`` over that set, whose mask moves on every ``advance_i``. A requester that does
  not request keeps its credits until the next reload. Assertions: ``a_gnt_onehot``,
  ``a_gnt_not_eligible``, ``a_no_idle`` (``gnt_valid_o`` equals ``|req_i``),
  ``a_advance_no_gnt``, ``a_gnt_no_credit``, ``a_known_gnt``, ``a_starve_bound`` (the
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

``axl_ram_1p``, ``axl_ram_2p``, ``axl_ram_2p_be``
  Behavioural model: an unpacked array written in a plain ``always`` block (the simulation-only
  fill in an ``initial`` block also writes it, which ``always_ff`` forbids) and a registered read
  that updates only on a read. The fill of every RAM model (these cells and the macro models
  ``axl_fakeram_model`` and ``axl_fakeregfile_model``) is one package function,
  ``axl_pkg::sim_ram_word``: each word from the model's own xorshift64 generator (started by
  ``axl_pkg::sim_ram_seed`` from the instance path and ``+seed``), one draw per 64 bits, never
  from the simulator's random stream; ``+axl_ram_zero`` zero-fills. An out-of-range address is not checked (the cells have no reset, so such a check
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
  per-bit write mask ``wmask_in`` is the tiler's ``wmask_i`` (all ones from ``axl_ram_2p``, the
  byte enables widened to bits from ``axl_ram_2p_be``); write data and mask are zero-padded to
  whole macros. The behavioural model ``axl_fakeregfile_model`` holds the
  assumptions that the platform's views leave open (its Liberty and LEF files give pins and
  timing, no function, and the flow's own Verilog model of these macros has the pins of the
  single-port macros, not those of the LEF): active-high ``ren_in``, ``wen_in`` and
  ``wmask_in``, read data held while not read, and the old word for a read of the word being
  written at the same edge. The reorder buffer never reads a slot in the cycle its line is
  written, so it does not depend on the last assumption; the MSHR line buffer does read an entry
  in the cycle a merge or a refill beat writes it, and overrides the read word with that write
  from a bypass register (``bank.rst``, MSHR "Storage"), which is right with old or new data. The flop array
  of the behavioural ``axl_ram_2p_be`` is declared at module scope (``mem``; ``u_be.mem`` of an
  ``axl_ram_2p``), where a testbench's error injection can write it; with a macro it is unused
  and synthesis drops it.

  Clock gating of the ``axl_ram_2p_be`` flop form (the form that serves simulation and the arrays
  of at most ``FlopMaxBits`` bits on ASAP7, for ``axl_ram_2p`` too): a generate loop over the
  words (``gen_word[w]``) holds, per word, the decoded write enable ``word_we[w]``, one
  ``axl_clk_gate`` on it and one plain ``always @(posedge clk_word)`` block that writes ``mem[w]``
  only, the enabled lanes from ``wdata_i`` and the others from ``mem[w]`` (with every lane
  enabled, as from ``axl_ram_2p``, that select is constant and synthesis removes it). Each element of ``mem``
  thus has one driver, and ``mem`` stays the module-scope array that the testbenches and the
  ``initial`` fill write. slang ``-Weverything`` accepts this form (the ``always`` blocks are not
  ``always_ff``, and each writes a distinct constant element); Verilator's ``MULTIDRIVEN``
  check works per variable and reports it, so the declaration of ``mem`` carries a
  ``lint_off MULTIDRIVEN`` with that reason (Verilator documents the warning as a possible
  slowdown, not a wrong result). The read data register is an ``axl_cg_reg`` enabled by
  ``re_i``. Words narrower than 4 bits and ``FORMAL`` builds take plain enable flops, as
  ``axl_cg_reg``. Assertion ``a_word_we_onehot`` (at most one word written per cycle). In
  ``axl_ram_2p_asap7`` the registered row select is an ``axl_cg_reg`` (enable flops below 4
  bits, which is every shipped shape).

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
  Under ``SYNTHESIS`` with ``AXL_ASAP7``: the platform's integrated clock gate
  ``ICGx1_ASAP7_75t_R`` itself, ``CLK`` = ``clk_i``, ``ENA`` = ``en_i``, ``SE`` = ``test_en_i``,
  ``GCLK`` = ``clk_o`` (the cell's black-box module is ``rtl/common/asap7/ICGx1_ASAP7_75t_R.sv``;
  the flow reads the cell from its Liberty view). The flow's own ``OPENROAD_CLKGATE`` cell is not
  used, since its map file ties ``SE`` low. Under ``SYNTHESIS`` without
  ``AXL_ASAP7``: an empty ``(* blackbox *)`` module, so Yosys elaboration sees no latch.
  Assertion: ``a_gate_high_phase`` (sampled on the falling edge, vacuous while the latched enable
  is unknown, off at time zero: there the falling edge of the clock's initialization ends no
  high phase, and Verilator sampled ``clk_o`` before its first evaluation, which failed the
  check in ``tb_axl_formal`` seed 2 once FIFOs held gates).

``axl_cg_reg``
  ``Width`` flops without reset or enable multiplexer, clocked by one ``axl_clk_gate`` whose
  enable is ``en_i``: the flops see a clock edge only in an enabled cycle. A group narrower than
  ``MinGateW`` is built as flops with an enable instead (``gen_enable``). The default of 4 bits
  comes from the ASAP7 cells: the gate (``ICGx1_ASAP7_75t_R``, 0.26 um2) costs about two enable
  multiplexers (``AO22x1_ASAP7_75t_R``, 0.13 um2 each), so a 4-bit group saves about one gate's
  area, which is left for the clock buffer that the gated net gets in clock-tree synthesis;
  single-bit and two-bit fields stay off the clock tree. Under ``FORMAL`` every width takes the
  enable form, since the proof tools time one clock; both forms load and hold in the same
  cycles. The enable is timed like a data input: the gate's Liberty setup and hold checks to the
  rising edge of ``clk_i`` (clock gating checks in OpenSTA, about 52 ps setup at the slow
  corner). Assertion: ``a_known_en`` (no reset port, so it checks from time zero). The cell has
  no unit test of its own in this revision; it runs inside the tests of the cells above.

  Users in ``rtl/common``: each ``axl_fifo`` entry, both ``axl_spill_reg`` slots, the read data
  register of ``axl_ram_2p`` and the row select of ``axl_ram_2p_asap7``; the word registers of
  the ``axl_ram_2p`` flop form use ``axl_clk_gate`` directly (reason above).

  Measured (``make synth-units SYNTH_UNITS=maint NUM_CORES=2``, the maintenance engine with its
  four-entry command queue and output spill register, Gateway configuration, 2026-12-19): before
  the gating 5,971 cells, 835 flops, 775 um2, worst setup slack 900.5 ps (register to register
  1,183.1 ps), worst hold slack 37.1 ps; with it 4,829 cells, 835 flops, 669 um2, 884.7 ps
  (1,173.9 ps), 31.1 ps, and six ``ICGx1_ASAP7_75t_R`` in the netlist (four entries, two
  slots). OpenSTA (``syn/sta.tcl`` and a check run by hand on that netlist) reports the gated
  flops as ``core_clk`` registers and each gate's ``ENA`` as a clock gating-check endpoint, at
  the slow corner for setup and the fast corner for hold; ``check_setup`` lists no unclocked
  register. The memory-side manager (``SYNTH_UNITS=mem_mgr``, three spill registers and the
  write-back line FIFO): 21,737 cells, 3,645 flops, 3,002 um2, 689.1 ps before; 18,789 cells,
  3,645 flops, 2,743 um2, 759.7 ps with eight ``ICGx1_ASAP7_75t_R``.

  Simulation cost, Verilator 5.052, Gateway testbench (``make COVERAGE=0
  build/test/gateway/<test>.1.res``), ``Verilator: cpu`` line of the log, two runs each,
  interleaved, on a loaded machine: ``perf_hit_bw`` 1.71 and 1.66 s before, 2.13 and 2.07 s
  after (about +24%); ``random`` 3.93 and 4.15 s before, 4.88 and 4.69 s after (about +18%).
  These gates are only those of the FIFOs, spill registers and two-port RAMs; more gated
  groups in the units add to the cost.

RAM-backed FIFO: ``axl_fifo_ram``
---------------------------------

A FIFO whose entries beyond the first two are held in an ``axl_ram_2p`` instead of flops, for
wide or deep queues. At its ports it behaves as ``axl_fifo`` with ``FallThrough = 0``, cycle for
cycle; a unit swaps one for the other by changing the module name of the instance.

Parameters
  ``Width`` (1 or more), ``Depth`` (2 or more, any value), ``FlopMaxBits`` (passed to the
  ``axl_ram_2p`` instance, at most 4,096; default 0, so that with ``AXL_ASAP7`` the RAM part is
  on the platform's macros whatever its size). ``CountW = $clog2(Depth + 1)`` (local parameter),
  as in ``axl_fifo``.

Ports
  Those of ``axl_fifo``, with the same names, directions and widths: ``clk_i``, ``rst_ni``,
  ``flush_i``, ``in_valid_i``, ``in_ready_o``, ``in_data_i[Width]``, ``out_valid_o``,
  ``out_ready_i``, ``out_data_o[Width]``, ``count_o[CountW]``.

Behaviour (the contract a test checks)
  - A push is ``in_valid_i && in_ready_o``, a pop ``out_valid_o && out_ready_i``. ``count_o`` is
    the number of entries held; at each rising edge it becomes ``count_o + push - pop``, or 0
    when ``flush_i`` is high.
  - ``in_ready_o`` is ``count_o < Depth`` and ``out_valid_o`` is ``count_o != 0``; both depend on
    state only. A full FIFO accepts no push in the cycle it is popped.
  - ``out_data_o`` is the oldest entry held; entries leave in the order they arrived. A push
    into an empty FIFO is at the output in the next cycle.
  - One push and one pop are accepted in every cycle at every fill level, also while the
    entries pass through the RAM: with ``in_valid_i`` and ``out_ready_i`` held high the FIFO
    never deasserts ``in_ready_o`` (unless full) nor ``out_valid_o`` (unless empty).
  - ``flush_i`` empties the FIFO at the next edge and drops the push and the pop of its cycle.
  - While ``out_valid_o && !out_ready_i && !flush_i``, ``out_valid_o`` stays high and
    ``out_data_o`` keeps its value in the next cycle.
  - There is no combinational path from ``in_valid_i`` or ``in_data_i`` to any output, nor from
    ``out_ready_i`` to any output; ``out_data_o`` is driven by a register only.
  - The payload is not reset: after reset or a flush no output depends on what the RAM or the
    payload registers held before, and the RAM's initial content is never read.

Structure
  The entries, oldest first, are in the head register ``H`` (drives ``out_data_o``), the
  prefetch register ``P``, the RAM read in flight (issued in the previous cycle, its data on the
  RAM's read port), and the RAM, a circular buffer of ``Depth - 2`` words with a write pointer,
  a read pointer and an occupancy count (no RAM when ``Depth`` is 2). An entry is in the RAM
  only while ``H`` and one of ``P`` or the read in flight are occupied, so the next entry after
  the head is always in a register or on the RAM's read port, and the oldest RAM entry is read
  in the cycle the head is popped: the pop after a pop finds its entry in ``H``. A push goes
  into ``H`` or ``P`` directly (not through the RAM) when the RAM holds nothing and ``H`` and
  ``P`` have room after the cycle's pop and the landing of the read in flight; otherwise it is
  written into the RAM. Landing order at an edge: the entry kept from ``H`` or ``P``, then the
  read in flight, then the push. ``H`` loads from ``P``, the RAM's read data or ``in_data_i``;
  ``P`` from the RAM's read data or ``in_data_i``; both are ``axl_cg_reg`` groups loaded only
  when their entry changes. The RAM never reads and writes one address in the same cycle (a
  read needs an entry in the RAM, and a write into a full RAM would need a full FIFO), so the
  wrapper's rule for that case is never used.

Latency and timing
  Push to ``out_valid_o``: one cycle into an empty FIFO, as ``axl_fifo``. The RAM's read data
  reaches ``H`` and ``P`` through a 3-to-1 and a 2-to-1 multiplexer (on ASAP7 the macro's access
  time, about 220 ps, plus the multiplexer, within one cycle); ``out_data_o`` leaves from the
  flops of ``H``. ``out_ready_i`` drives, through a few gates, the RAM's read enable, its write
  enable, the read pointer and the clock-gate enables of ``H`` and ``P``: the consumer's ready
  must arrive early enough for a macro pin (50 ps setup) and a clock-gate enable.

Cost
  ``2 * Width`` payload flops (clock-gated), an ``axl_ram_2p`` of ``Width x (Depth - 2)`` bits,
  and about ``4 * $clog2(Depth)`` control flops (count, RAM count, two pointers, three valids).

Assertions
  ``a_count_bound`` (where the count register can encode more than ``Depth``), ``a_push_full``,
  ``a_pop_empty``, ``a_out_stable`` (except across a flush), ``a_known_ctrl``, and on the
  structure: ``a_count_sum`` (``count_o`` equals the entries in ``H``, ``P``, the read in
  flight and the RAM), ``a_head_valid`` (``H`` occupied exactly when the FIFO is not empty),
  ``a_stage_order`` (``P`` or a read in flight only behind an occupied ``H``, never both at
  once: the two output registers are the two slots a read lands in), ``a_ram_behind_stage``
  (RAM entries only while ``H`` and ``P`` or the read in flight are occupied), ``a_ram_bound``
  and ``a_ram_rw_distinct`` (no read and write of one address in one cycle).
