// Clock gate wrapper: clk_o = clk_i while (en_i or test_en_i) was high at the last low phase.
//
// Simulation: the usual latch-based integrated clock gate; the enable is latched while clk_i is
// low, so clk_o never glitches and a change of en_i takes effect at the next rising edge.
// test_en_i forces the clock on for scan.
// Synthesis: with AXL_ASAP7 the gate is the layout flow's OPENROAD_CLKGATE cell (mapped by the
// flow onto the platform's ICG). Without AXL_ASAP7 (plain Yosys elaboration) the module is an
// empty black box, so elaboration finds no latch; this is deliberate: a clock gate is a
// library cell, never inferred logic.
// Latency: enable to gated clock, one low phase of clk_i. No handshake.
`include "axl_assert.svh"

`ifdef SYNTHESIS
`ifndef AXL_ASAP7 (* blackbox *)
`endif
`endif
module axl_clk_gate (
    input  logic clk_i,      // clock in
    input  logic en_i,       // functional enable
    input  logic test_en_i,  // scan enable, forces the clock on
    output logic clk_o       // gated clock
);

`ifdef SYNTHESIS
`ifdef AXL_ASAP7
  OPENROAD_CLKGATE u_icg (
      .CK (clk_i),
      .E  (en_i | test_en_i),
      .GCK(clk_o)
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
  // exactly when the latched enable was. A falling edge at time 0 is the clock's initial value,
  // not the end of a high phase: the sampled clk_o has not been computed yet.
  `AXL_ASSERT(a_gate_high_phase, !$isunknown(en_latch) && ($time != 0) |-> (clk_o == en_latch),
              !clk_i, 1'b1)
`endif

endmodule
