// Simulation model of an ASAP7 fakeram macro: single port, Depth words of Width bits, no write
// mask, used only inside the macro black-box modules of this folder.
//
// Latency: rd_out is valid the cycle after a read (ce_in high, we_in low) and holds otherwise;
// a write leaves rd_out unchanged. The array starts with pseudo-random content of its own
// generator (axl_pkg::sim_ram_seed, no draw from the simulator's random stream) unless the
// plusarg +axl_ram_zero is given. Pins keep the macro's names (clk, ce_in, we_in, addr_in,
// wd_in, rd_out) so that the black-box modules connect them one to one.
`include "axl_assert.svh"

module axl_fakeram_model #(
    parameter int unsigned Width = 64,  // word width of the macro
    parameter int unsigned Depth = 256,  // words of the macro, a power of two
    localparam int unsigned AddrW = $clog2(Depth)  // address width
) (
    input  logic             clk,      // clock
    input  logic             ce_in,    // chip enable: read or write in this cycle
    input  logic             we_in,    // 1: write, 0: read
    input  logic [AddrW-1:0] addr_in,  // word address
    input  logic [Width-1:0] wd_in,    // write data
    output logic [Width-1:0] rd_out    // read data
);

  logic [Width-1:0] mem[Depth];

  // Plain always rather than always_ff: the fill below also writes the array.
  always @(posedge clk) begin : p_write
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin : p_read
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

  // Simulation only (the model is read, never instantiated, in synthesis).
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

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, axl_pkg::is_pow2(Depth) && Depth >= 2, "Depth: power of two")

  `AXL_ASSERT(a_known_req, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
