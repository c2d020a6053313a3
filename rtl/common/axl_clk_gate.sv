// Clock gate wrapper: clk_o = clk_i while (en_i or test_en_i) was high at the last low phase.
//
// Simulation: the usual latch-based integrated clock gate; the enable is latched while clk_i is
// low, so clk_o never glitches and a change of en_i takes effect at the next rising edge.
// test_en_i (the block's scan test mode) forces the clock on, latched like en_i.
// Synthesis: with AXL_ASAP7 the gate is the platform's integrated clock gate ICGx1_ASAP7_75t_R
// with test_en_i on its SE pin (the flow's OPENROAD_CLKGATE map ties SE low, so it is not
// used). Without AXL_ASAP7 (plain Yosys elaboration) the module is an empty black box, so
// elaboration finds no latch; this is deliberate: a clock gate is a library cell, never
// inferred logic.
// Latency: enable to gated clock, one low phase of clk_i. No handshake.
`include "axl_assert.svh"

`ifdef SYNTHESIS
`ifndef AXL_ASAP7 (* blackbox *)
`endif
`endif
module axl_clk_gate (
    input  logic clk_i,      // clock in
    input  logic en_i,       // functional enable
    input  logic test_en_i,  // test enable (scan test mode), forces the clock on
    output logic clk_o       // gated clock
);

`ifdef SYNTHESIS
`ifdef AXL_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`endif
`else
  logic en_latch;  // enable held through the high phase of clk_i

  always_latch begin : p_en_latch
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;

  // ---------------------------------------------------------------------------------------------
  // Assertions (no reset port: a check is vacuous while the latched enable is unknown)
  // ---------------------------------------------------------------------------------------------
  // Sampled at the falling edge of clk_i: during the high phase that just ended, clk_o was high
  // exactly when the latched enable was. Checked from the first rising edge on: a clock whose
  // random initial value is 1 falls at time 0 without a high phase before it.
  bit seen_rise;  // simulation only: a rising edge of clk_i has been seen
  initial seen_rise = 1'b0;
  always @(posedge clk_i) seen_rise <= 1'b1;
  `AXL_ASSERT(a_gate_high_phase, !$isunknown(en_latch) |-> (clk_o == en_latch), !clk_i, seen_rise)
`endif

endmodule
