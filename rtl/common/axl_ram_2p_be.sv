// Two-port synchronous RAM wrapper with byte write enables: one write port and one read port on
// the same clock, Depth words of Width bits in byte lanes (the last lane holds Width mod 8 bits
// when Width is not a whole number of bytes); a write stores the lanes whose wbe_i bit is set
// and keeps the others. axl_ram_2p is this cell with every lane enabled.
// Latency: rdata_o is valid the cycle after re_i and holds until the next read. A read of the
// address written in the same cycle returns the old data. No reset: nothing may rely on the
// content of an unwritten byte. In simulation the array starts with pseudo-random content
// (axl_pkg::sim_ram_word) unless the plusarg +axl_ram_zero is given, which zero-fills it.
// Technology: with AXL_ASAP7 defined, an array over FlopMaxBits bits is tiled onto the
// platform's one-read-one-write fakeregfile macros (axl_ram_2p_asap7), whose per-bit write mask
// takes the lane enables; a smaller array stays as flops. Flop form: each word is a
// clock-gated group (one axl_clk_gate, enabled by a write of that word) whose flops load the
// enabled lanes, the read data register a group gated by re_i; plain enable flops under FORMAL
// or for words narrower than 4 bits.
// Handshake: none; a read and a write are performed in the cycle they are presented. Addresses
// must be below Depth (an out-of-range write is dropped by the model).
`include "axl_assert.svh"

module axl_ram_2p_be #(
    parameter int unsigned Width = 64,  // word width in bits
    parameter int unsigned Depth = 16,  // words, 1 or more
    // Largest array (Width * Depth bits) kept in flops with AXL_ASAP7; a larger one goes onto
    // macros. The flow's limit (4,096) by default; 0 puts any array onto macros.
    parameter int unsigned FlopMaxBits = 4096,
    localparam int unsigned Bytes = (Width + 7) / 8,  // byte lanes of a word
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth)  // address width
) (
    input  logic             clk_i,        // clock
    input  logic             test_mode_i,  // scan test mode
    // Write port
    input  logic             we_i,         // write in this cycle
    input  logic [AddrW-1:0] waddr_i,      // write address
    input  logic [Width-1:0] wdata_i,      // write data
    input  logic [Bytes-1:0] wbe_i,        // 1: write this byte lane
    // Read port
    input  logic             re_i,         // read in this cycle
    input  logic [AddrW-1:0] raddr_i,      // read address
    output logic [Width-1:0] rdata_o       // read data, one cycle after re_i
);

`ifdef AXL_ASAP7
  localparam bit UseMacro = (Width * Depth) > FlopMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif
  // Words of the flop form get a clock gate from axl_cg_reg's default width up (the reason is in
  // that cell's header); proofs (FORMAL) time one clock and take the enable form, as that cell.
  localparam int unsigned MinGateW = 4;
`ifdef FORMAL
  localparam bit GateWords = 1'b0;
`else
  localparam bit GateWords = Width >= MinGateW;
`endif

  logic [Width-1:0] wmask;  // lane enables widened to bits

  for (genvar i = 0; i < Width; i++) begin : gen_mask
    assign wmask[i] = wbe_i[i/8];
  end

  // The flop array is declared at module scope, where a testbench's error injection reaches it
  // (u_ram.mem); with macros it is left unused and synthesis drops it. Each word is written by
  // its own always block on its own gated clock: one driver per element, which Verilator's
  // MULTIDRIVEN check (per variable, not per element) reports; the simulation is not affected.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off MULTIDRIVEN */
  logic [Width-1:0] mem[Depth];
  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  if (UseMacro) begin : gen_macro
    axl_ram_2p_asap7 #(
        .Width(Width),
        .Depth(Depth)
    ) u_tiles (
        .clk_i  (clk_i),
        .test_mode_i(test_mode_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .wmask_i(wmask),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : gen_flops
    logic [Width-1:0] rdata_d;
    logic [Depth-1:0] word_we;  // word w takes the enabled lanes of wdata_i at the next edge

    // One clock-gated group per word, each written by its own always block (one element of mem
    // each, so no element has two drivers); plain always rather than always_ff because the
    // simulation-only fill below also writes the array. An out-of-range write enables no word.
    // With every lane enabled (axl_ram_2p) the lane select folds away in synthesis.
    for (genvar w = 0; w < Depth; w++) begin : gen_word
      localparam logic [AddrW-1:0] WordAddr = AddrW'(unsigned'(w));

      assign word_we[w] = we_i && (waddr_i == WordAddr);

      if (!GateWords) begin : gen_enable
        always @(posedge clk_i) begin : p_word
          if (word_we[w]) begin
            mem[w] <= (wdata_i & wmask) | (mem[w] & ~wmask);
          end
        end
      end else begin : gen_gated
        logic clk_word;  // clk_i in cycles that write this word

        axl_clk_gate u_cg (
            .clk_i    (clk_i),
            .en_i     (word_we[w]),
            .test_en_i(test_mode_i),  // scan test mode: the gate on
            .clk_o    (clk_word)
        );

        always @(posedge clk_word) begin : p_word
          mem[w] <= (wdata_i & wmask) | (mem[w] & ~wmask);
        end
      end
    end

    // The read samples the array before the write of the same edge lands: old data. The read
    // data register is a clock-gated group loaded by re_i.
    assign rdata_d = mem[raddr_i];

    axl_cg_reg #(
        .Width   (Width),
        .MinGateW(MinGateW)
    ) u_rdata (
        .clk_i(clk_i),
        .test_mode_i(test_mode_i),
        .en_i(re_i),
        .d_i(rdata_d),
        .q_o(rdata_o)
    );

`ifndef SYNTHESIS
    initial begin : p_fill
      // rng is read and advanced by sim_ram_word (inout), which Verilator does not count as a use.
      /* verilator lint_off UNUSEDSIGNAL */
      longint unsigned rng;
      /* verilator lint_on UNUSEDSIGNAL */
      bit zero;
      zero = $test$plusargs("axl_ram_zero") != 0;
      rng  = axl_pkg::sim_ram_seed($sformatf("%m"));
      for (int unsigned i = 0; i < Depth; i++) begin
        mem[i] = Width'(axl_pkg::sim_ram_word(rng, Width, zero));
      end
    end
`endif
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions (the cell has no reset: checks fire only on a request known to be high)
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 1, "Depth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_flop_max, FlopMaxBits <= 4096,
                  "FlopMaxBits must not exceed the flow's 4,096-bit flop array limit")

  `AXL_ASSERT(a_known_wr, we_i |-> !$isunknown({waddr_i, wbe_i}), clk_i, 1'b1)
  `AXL_ASSERT(a_known_rd, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  if (!UseMacro) begin : gen_chk_flops
    `AXL_ASSERT_ONEHOT0(a_word_we_onehot, gen_flops.word_we, clk_i, 1'b1)
  end

endmodule
