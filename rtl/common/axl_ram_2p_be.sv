// Two-port synchronous RAM wrapper with byte write enables: one write port and one read port on
// the same clock, Depth words of Width bits (a whole number of bytes); a write stores the bytes
// whose wbe_i bit is set and keeps the others.
//
// Latency: rdata_o is valid the cycle after re_i and holds until the next read. A read of the
// address written in the same cycle returns the old data. No reset: nothing may rely on the
// content of an unwritten byte. In simulation the array starts with pseudo-random content
// (axl_pkg::sim_ram_seed) unless the plusarg +axl_ram_zero is given, which zero-fills it.
// Technology: with AXL_ASAP7 defined, an array over FlopMaxBits bits is tiled onto the
// platform's one-read-one-write fakeregfile macros (axl_ram_2p_asap7), whose per-bit write mask
// takes the byte enables; a smaller array is a flop array with a per-byte enable.
// Handshake: none; a read and a write are performed in the cycle they are presented. Addresses
// must be below Depth (an out-of-range write is dropped by the model).
`include "axl_assert.svh"

module axl_ram_2p_be #(
    parameter int unsigned Width = 64,  // word width in bits, a multiple of 8
    parameter int unsigned Depth = 16,  // words, 1 or more
    // Largest array (Width * Depth bits) kept in flops with AXL_ASAP7; a larger one goes onto
    // macros. The flow's limit (4,096) by default; 0 puts any array onto macros.
    parameter int unsigned FlopMaxBits = 4096,
    localparam int unsigned Bytes = Width / 8,  // byte lanes of a word
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth)  // address width
) (
    input  logic             clk_i,        // clock
    // Unused where the flop form has no clock gate (per-byte enable flops).
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             test_mode_i,  // scan test mode
    /* verilator lint_on UNUSEDSIGNAL */
    // Write port
    input  logic             we_i,         // write in this cycle
    input  logic [AddrW-1:0] waddr_i,      // write address
    input  logic [Width-1:0] wdata_i,      // write data
    input  logic [Bytes-1:0] wbe_i,        // 1: write this byte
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

  if (UseMacro) begin : gen_macro
    logic [Width-1:0] wmask;  // byte enables widened to bits

    for (genvar b = 0; b < Bytes; b++) begin : gen_mask
      assign wmask[8*b+:8] = {8{wbe_i[b]}};
    end

    axl_ram_2p_asap7 #(
        .Width(Width),
        .Depth(Depth)
    ) u_tiles (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .we_i       (we_i),
        .waddr_i    (waddr_i),
        .wdata_i    (wdata_i),
        .wmask_i    (wmask),
        .re_i       (re_i),
        .raddr_i    (raddr_i),
        .rdata_o    (rdata_o)
    );
  end else begin : gen_flops
    logic [Width-1:0] mem     [Depth];
    logic [Width-1:0] rdata_q;

    // Plain always rather than always_ff: the simulation-only fill below also writes the array.
    always @(posedge clk_i) begin : p_write
      if (we_i && (32'(waddr_i) < Depth)) begin
        for (int unsigned b = 0; b < Bytes; b++) begin
          if (wbe_i[b]) mem[waddr_i][8*b+:8] <= wdata_i[8*b+:8];
        end
      end
    end

    // The read samples the array before the write of the same edge lands: old data.
    always_ff @(posedge clk_i) begin : p_read
      if (re_i) rdata_q <= mem[raddr_i];
    end

    assign rdata_o = rdata_q;

`ifndef SYNTHESIS
    initial begin : p_fill
      logic [Width-1:0] word;
      longint unsigned rng;
      bit zero;
      zero = $test$plusargs("axl_ram_zero") != 0;
      rng  = axl_pkg::sim_ram_seed($sformatf("%m"));
      for (int unsigned i = 0; i < Depth; i++) begin
        word = '0;
        if (!zero) begin
          for (int unsigned j = 0; j < (Width + 63) / 64; j++) begin
            rng  = axl_pkg::sim_ram_next(rng);
            word = Width'({word, rng});
          end
        end
        mem[i] = word;
      end
    end
`endif
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions (the cell has no reset: checks fire only on a request known to be high)
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 1, "Depth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_width, (Width >= 8) && (Width % 8 == 0), "Width: whole bytes")
  `AXL_ELAB_CHECK(gen_chk_flop_max, FlopMaxBits <= 4096,
                  "FlopMaxBits must not exceed the flow's 4,096-bit flop array limit")

  `AXL_ASSERT(a_known_wr, we_i |-> !$isunknown({waddr_i, wbe_i}), clk_i, 1'b1)
  `AXL_ASSERT(a_known_rd, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule
