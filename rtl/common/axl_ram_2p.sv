// Two-port synchronous RAM wrapper: one write port and one read port on the same clock, Depth
// words of Width bits, no write mask: axl_ram_2p_be with every byte lane enabled, so that the
// flop model, the macro tiling and the simulation fill exist once.
//
// Latency: rdata_o is valid the cycle after re_i and holds until the next read. A read of the
// address written in the same cycle returns the old data. No reset: nothing may rely on the
// content of an unwritten word. In simulation the array starts with pseudo-random content of its
// own generator (axl_pkg::sim_ram_word, no draw from the simulator's random stream) unless the
// plusarg +axl_ram_zero is given, which zero-fills it.
// Technology: with AXL_ASAP7 defined, an array over FlopMaxBits bits is tiled in width and
// depth onto one type of the platform's one-read-one-write fakeregfile macros
// (axl_ram_2p_asap7, write mask all ones); smaller arrays stay as flops, each word a
// clock-gated group and the read data a group gated by re_i (axl_ram_2p_be). The flop array
// is u_be.mem.
// Handshake: none; a read and a write are performed in the cycle they are presented. Addresses
// must be below Depth (an out-of-range write is dropped by the model).
`include "axl_assert.svh"

module axl_ram_2p #(
    parameter int unsigned Width = 32,  // word width in bits
    parameter int unsigned Depth = 64,  // words, 1 or more
    // Largest array (Width * Depth bits) kept in flops with AXL_ASAP7; a larger one goes onto
    // macros. The flow's limit (4,096) by default; 0 puts any array onto macros.
    parameter int unsigned FlopMaxBits = 4096,
    localparam int unsigned Bytes = (Width + 7) / 8,  // byte lanes of axl_ram_2p_be
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth)  // address width
) (
    input  logic             clk_i,        // clock
    input  logic             test_mode_i,  // scan test mode
    // Write port
    input  logic             we_i,         // write in this cycle
    input  logic [AddrW-1:0] waddr_i,      // write address
    input  logic [Width-1:0] wdata_i,      // write data
    // Read port
    input  logic             re_i,         // read in this cycle
    input  logic [AddrW-1:0] raddr_i,      // read address
    output logic [Width-1:0] rdata_o       // read data, one cycle after re_i
);

  axl_ram_2p_be #(
      .Width      (Width),
      .Depth      (Depth),
      .FlopMaxBits(FlopMaxBits)
  ) u_be (
      .clk_i  (clk_i),
      .test_mode_i(test_mode_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .wbe_i  ({Bytes{1'b1}}),  // whole words
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions (the parameters and the ports are checked in axl_ram_2p_be)
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 1, "Depth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")

endmodule
