// Spill register: a two-entry skid buffer that cuts every combinational path between its input
// and output sides (valid, ready and data) while sustaining one transfer per cycle.
//
// Latency: one cycle from an input transfer to out_valid_o. in_ready_o and out_valid_o come
// straight from flops. The output entry (A) feeds out_data_o; the skid entry (B) catches the one
// payload that arrives in the cycle the output stalls, and in_ready_o falls while B is full.
// Handshakes: valid/ready on both sides. Order is kept: B always drains into A before a new
// input is accepted. Each entry's payload is a clock-gated register group (axl_cg_reg), not
// reset; only the two occupancy flags are reset.
`include "axl_assert.svh"

module axl_spill_reg #(
    parameter int unsigned Width = 8  // payload width in bits
) (
    input  logic             clk_i,        // clock
    input  logic             rst_ni,       // asynchronous reset, active low
    input  logic             test_mode_i,  // scan test mode
    // Input side
    input  logic             in_valid_i,   // input payload valid
    output logic             in_ready_o,   // skid entry free
    input  logic [Width-1:0] in_data_i,    // input payload
    // Output side
    output logic             out_valid_o,  // output entry holds a payload
    input  logic             out_ready_i,  // consumer takes the output entry
    output logic [Width-1:0] out_data_o    // output payload
);

  logic a_full_d, a_full_q;  // output entry occupied
  logic b_full_d, b_full_q;  // skid entry occupied
  logic [Width-1:0] a_data_d;
  logic [Width-1:0] a_data_q;
  logic [Width-1:0] b_data_q;
  logic in_fire;
  logic a_free;  // output entry empty or emptied in this cycle
  logic a_load;  // output entry takes a new payload
  logic a_from_b;  // the new output payload comes from the skid entry
  logic b_load;  // skid entry takes the input payload

  assign in_fire  = in_valid_i && !b_full_q;
  assign a_free   = !a_full_q || out_ready_i;
  assign a_from_b = a_free && b_full_q;
  assign a_load   = a_from_b || (a_free && in_fire);
  assign b_load   = in_fire && !a_free;

  // Occupancy. When B is full the input is stalled, so A refills from B only.
  always_comb begin
    a_full_d = a_full_q;
    if (a_free) begin
      a_full_d = b_full_q || in_fire;
    end
  end

  always_comb begin
    b_full_d = b_full_q;
    if (a_from_b) begin
      b_full_d = 1'b0;
    end else if (b_load) begin
      b_full_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      a_full_q <= 1'b0;
      b_full_q <= 1'b0;
    end else begin
      a_full_q <= a_full_d;
      b_full_q <= b_full_d;
    end
  end

  // Payload entries: clock-gated register groups, loaded only in the cycle they take a payload.
  assign a_data_d = a_from_b ? b_data_q : in_data_i;

  axl_cg_reg #(
      .Width(Width)
  ) u_a_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (a_load),
      .d_i        (a_data_d),
      .q_o        (a_data_q)
  );

  axl_cg_reg #(
      .Width(Width)
  ) u_b_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (b_load),
      .d_i        (in_data_i),
      .q_o        (b_data_q)
  );

  assign in_ready_o  = !b_full_q;
  assign out_valid_o = a_full_q;
  assign out_data_o  = a_data_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")

  `AXL_ASSERT_NEVER(a_b_without_a, b_full_q && !a_full_q)
  `AXL_ASSERT_NEVER(a_load_both, a_load && b_load)
  `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o, out_ready_i, out_data_o)
  `AXL_ASSERT_KNOWN(a_known_ctrl, {in_ready_o, out_valid_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
