// Simulation model of an ASAP7 fakeregfile macro: one read port and one write port, each with
// its own clock pin, Depth words of Width bits, a per-bit write mask. Used only inside the
// macro black-box modules of this folder.
//
// Latency: rdata_out is valid the cycle after a read (ren_in high at a rising rclk) and holds
// otherwise. A write (wen_in high at a rising wclk) stores the bits whose wmask_in bit is set.
// A read of the word written at the same edge returns the old word. The platform's Liberty and
// LEF views give pins and timing but no function: the active-high enables and mask, the held
// read data and the old-data rule are this model's, the same as the single-port model's. The
// array starts with pseudo-random content of its own generator (axl_pkg::sim_ram_seed, no draw
// from the simulator's random stream) unless the plusarg +axl_ram_zero is given. Pins keep the
// macro's names so that the black-box modules connect them one to one.
`include "axl_assert.svh"

module axl_fakeregfile_model #(
    parameter int unsigned Width = 64,  // word width of the macro
    parameter int unsigned Depth = 64,  // words of the macro, a power of two
    localparam int unsigned AddrW = $clog2(Depth)  // address width
) (
    // Read port
    input  logic             rclk,       // read clock
    input  logic             ren_in,     // read in this cycle
    input  logic [AddrW-1:0] raddr_in,   // read address
    output logic [Width-1:0] rdata_out,  // read data
    // Write port
    input  logic             wclk,       // write clock
    input  logic             wen_in,     // write in this cycle
    input  logic [AddrW-1:0] waddr_in,   // write address
    input  logic [Width-1:0] wdata_in,   // write data
    input  logic [Width-1:0] wmask_in    // 1: write this bit
);

  logic [Width-1:0] mem[Depth];

  // Plain always rather than always_ff: the fill below also writes the array.
  always @(posedge wclk) begin : p_write
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Nonblocking write above: a read at the same edge samples the old word.
  always_ff @(posedge rclk) begin : p_read
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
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
  // Assertions (no reset on the macro: the checks fire only on an enable known to be high)
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, axl_pkg::is_pow2(Depth) && Depth >= 2, "Depth: power of two")

  `AXL_ASSERT(a_known_wr, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)
  `AXL_ASSERT(a_known_rd, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)

endmodule
