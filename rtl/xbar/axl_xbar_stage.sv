// Request crossbar, request register of one bank: a spill register of requests (output entry A
// and skid entry B, as axl_spill_reg) whose headers and data parts are stored apart.
//
// The request granted by the bank's arbiter (one-hot in_gnt_i) is selected by an AND-OR of the
// requesters' queue heads. A request goes to A when A is free or freed in this cycle, else to B.
// The data part of an operation with data (WRITE, ATOMIC, SPM_WRITE) is selected from the ports'
// data inputs by the grant masked with a per-port decode of the heads' operation, and goes into
// A's or B's data register with its header; A takes B's data when B moves up. Every other
// operation leaves with its data part zero. So the stage takes one request per cycle for reads
// and writes alike, and a request in B holds no storage of its requester.
// Latency: one cycle from a transfer to out_valid_o. in_ready_o and out_valid_o come from
// flops. Handshakes: valid/ready; the arbiter's grant is the input valid and is transferred when
// in_ready_o is high. Order is kept: B always drains into A before a new request is taken.
`include "axl_assert.svh"

module axl_xbar_stage #(
    parameter int unsigned NumReq   = 6,  // requesters
    parameter int unsigned NumPorts = 4   // requesters 0 .. NumPorts-1 may send data
) (
    input  logic                                  clk_i,        // clock
    input  logic                                  rst_ni,       // asynchronous reset, low
    input  logic                                  test_mode_i,  // scan test mode
    // Arbiter side
    input  logic                                  in_valid_i,   // a grant is present
    output logic                                  in_ready_o,   // skid entry free
    input  logic                   [  NumReq-1:0] in_gnt_i,     // one-hot grant
    input  axl_pkg::axl_req_cmd_t  [  NumReq-1:0] in_hdr_i,     // queue heads
    input  axl_pkg::axl_req_data_t [NumPorts-1:0] in_data_i,    // ports' head data
    // Bank side
    output logic                                  out_valid_o,  // request valid
    input  logic                                  out_ready_i,  // bank takes the request
    output axl_pkg::axl_req_t                     out_req_o     // request
);

  import axl_pkg::*;

  localparam int unsigned HdrW = $bits(axl_req_cmd_t);
  localparam int unsigned DataW = $bits(axl_req_data_t);

  logic a_full_d, a_full_q;  // output entry occupied
  logic b_full_d, b_full_q;  // skid entry occupied
  logic                        in_fire;
  logic                        a_free;  // output entry empty or emptied in this cycle
  logic                        a_load;  // output entry takes a new request
  logic                        a_from_b;  // the new output request comes from the skid entry
  logic                        b_load;  // skid entry takes the granted request
  logic         [    HdrW-1:0] gnt_hdr;  // header of the granted request
  logic                        gnt_data_op;  // it carries data
  logic         [NumPorts-1:0] head_data_op;  // port's head carries data
  logic         [NumPorts-1:0] gnt_data_src;  // port whose data the granted request carries
  logic         [   DataW-1:0] gnt_data;  // data of the granted request, zero for one without
  logic         [   DataW-1:0] a_data_d;
  logic         [   DataW-1:0] a_data_q;
  logic         [   DataW-1:0] b_data_q;
  logic         [    HdrW-1:0] a_hdr_d;
  logic         [    HdrW-1:0] a_hdr_q;
  logic         [    HdrW-1:0] b_hdr_q;
  // Records of the selected and the skid entry's headers; only their operation is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_req_cmd_t                gnt_hdr_s;
  axl_req_cmd_t                b_hdr_s;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_fire  = in_valid_i && !b_full_q;
  assign a_free   = !a_full_q || out_ready_i;
  assign a_from_b = a_free && b_full_q;
  assign a_load   = a_from_b || (a_free && in_fire);
  assign b_load   = in_fire && !a_free;

  // AND-OR selection by the one-hot grant: no encoder between the arbiter and the payload.
  always_comb begin : p_gnt_hdr
    gnt_hdr = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      gnt_hdr = gnt_hdr | (HdrW'(in_hdr_i[r]) & {HdrW{in_gnt_i[r]}});
    end
  end

  assign gnt_hdr_s   = axl_req_cmd_t'(gnt_hdr);
  assign b_hdr_s     = axl_req_cmd_t'(b_hdr_q);
  assign gnt_data_op = op_has_data(gnt_hdr_s.op);

  // Which heads carry data is decoded per port before the grant, so that the data selection
  // waits for the grant only, not for the selected header's operation.
  for (genvar r = 0; r < NumPorts; r++) begin : gen_head_data
    assign head_data_op[r] = op_has_data(in_hdr_i[r].op);
  end
  assign gnt_data_src = in_gnt_i[NumPorts-1:0] & head_data_op;

  // The data selection: the granted port's head data (its input or its slot), zero for a request
  // without data. It feeds both data registers; A takes B's data when B moves up.
  always_comb begin : p_gnt_data
    gnt_data = '0;
    for (int unsigned r = 0; r < NumPorts; r++) begin
      gnt_data = gnt_data | (DataW'(in_data_i[r]) & {DataW{gnt_data_src[r]}});
    end
  end

  assign a_hdr_d  = a_from_b ? b_hdr_q : gnt_hdr;
  assign a_data_d = a_from_b ? b_data_q : gnt_data;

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

  axl_cg_reg #(
      .Width(HdrW)
  ) u_a_hdr (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(a_load),
      .d_i(a_hdr_d),
      .q_o(a_hdr_q)
  );

  axl_cg_reg #(
      .Width(HdrW)
  ) u_b_hdr (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(b_load),
      .d_i(gnt_hdr),
      .q_o(b_hdr_q)
  );

  axl_cg_reg #(
      .Width(DataW)
  ) u_a_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(a_load),
      .d_i(a_data_d),
      .q_o(a_data_q)
  );

  axl_cg_reg #(
      .Width(DataW)
  ) u_b_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(b_load),
      .d_i(gnt_data),
      .q_o(b_data_q)
  );

  assign in_ready_o  = !b_full_q;
  assign out_valid_o = a_full_q;
  assign out_req_o   = req_join(axl_req_cmd_t'(a_hdr_q), axl_req_data_t'(a_data_q));

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_req, (NumPorts >= 1) && (NumPorts <= NumReq),
                  "NumPorts must be 1 to NumReq")

  `AXL_ASSERT_NEVER(a_b_without_a, b_full_q && !a_full_q)
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, in_gnt_i)
  `AXL_ASSERT(a_gnt_valid, in_valid_i == |in_gnt_i)
  // Only a request of a port carries data, and the per-port decode agrees with the selected
  // header's operation.
  `AXL_ASSERT_NEVER(a_aux_data, in_valid_i && gnt_data_op && !(|gnt_data_src))
  `AXL_ASSERT_NEVER(a_data_src_op, in_valid_i && (|gnt_data_src) && !gnt_data_op)
  // A request without data has a zero data part, in the skid entry and at the output.
  `AXL_ASSERT(a_b_no_data, b_full_q && !op_has_data(b_hdr_s.op) |-> (b_data_q == '0))
  `AXL_ASSERT(a_out_no_data, out_valid_o && !op_has_data(out_req_o.op
                             ) |-> (axl_req_data_t'(a_data_q) == '0))
  `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o, out_ready_i, out_req_o)
  `AXL_ASSERT_KNOWN(a_known_ctrl, {in_ready_o, out_valid_o})

`ifndef AXL_ASSERT_OFF
  // Cover point: an operation with data waits in the skid entry and moves up with its data.
  c_b_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) a_from_b && op_has_data(b_hdr_s.op));
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
