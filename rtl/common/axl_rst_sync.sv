// Reset synchronizer: asynchronous assertion, synchronous deassertion.
//
// rst_no falls as soon as rst_ni falls, without a clock, and rises on the Stages-th rising edge
// of clk_i after rst_ni rises, so every flop of the clk_i domain leaves reset in the same cycle.
// The flops form a chain of ones behind an asynchronous clear.
// Scan test mode (test_mode_i high, static): the chain is bypassed and rst_no = rst_ni, so the
// tester drives the domain's asynchronous reset straight from the pin.
// Latency: deassertion after Stages rising edges (none in test mode); assertion immediate.
// Handshake: none.
`include "axl_assert.svh"

module axl_rst_sync #(
    parameter int unsigned Stages = 2  // flops in the chain, 2 or more
) (
    input logic clk_i,  // clock of the reset domain
    input logic rst_ni,  // asynchronous reset in, active low
    input logic test_mode_i,  // scan test mode: rst_no follows rst_ni
    output logic rst_no  // reset out, active low, deasserted synchronously to clk_i
);

  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chain
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  // The bypass multiplexer is the only cell between the chain and the domain's resets; the
  // functional constraints set test_mode_i to 0 (case analysis).
  assign rst_no = test_mode_i ? rst_ni : chain_q[Stages-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously; the first check runs
  // during reset as well and so takes a constant disable.
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_stages, Stages >= 2, "Stages must be at least 2")

  `AXL_ASSERT(a_reset_passes, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `AXL_ASSERT(a_test_bypass, test_mode_i |-> (rst_no == rst_ni), clk_i, 1'b1)
  `AXL_ASSERT_KNOWN(a_known_rst, rst_no)
  /* verilator lint_on SYNCASYNCNET */

endmodule
