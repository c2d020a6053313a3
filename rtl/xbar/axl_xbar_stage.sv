// Request crossbar, request register of one bank: a spill register of request headers (output
// entry A and skid entry B, as axl_spill_reg) with a single data register beside entry A.
//
// The request granted by the bank's arbiter (one-hot in_gnt_i) is selected by an AND-OR of the
// requesters' queue heads. A header goes to A when A is free or freed in this cycle, else to B.
// The data part of an operation with data (WRITE, ATOMIC, SPM_WRITE) goes only to A's data
// register: a request that enters B leaves its data in its requester's data slot for this bank
// (hold_o), and the data is read from that slot when B moves into A (release_o frees the slot).
// So the stage holds two headers and one line of data and still takes one request per cycle for
// reads and writes alike. Every other operation leaves with its data part zero.
// Latency: one cycle from a transfer to out_valid_o. in_ready_o and out_valid_o come from
// flops; hold_o and release_o depend on out_ready_i. Handshakes: valid/ready; the arbiter's
// grant is the input valid and is transferred when in_ready_o is high. Order is kept: B always
// drains into A before a new request is taken.
`include "axl_assert.svh"

module axl_xbar_stage #(
    parameter int unsigned NumReq   = 6,  // requesters
    parameter int unsigned NumPorts = 4   // requesters 0 .. NumPorts-1 may send data
) (
    input  logic                                    clk_i,        // clock
    input  logic                                    rst_ni,       // asynchronous reset, low
    // Arbiter side
    input  logic                                    in_valid_i,   // a grant is present
    output logic                                    in_ready_o,   // skid entry free
    input  logic                     [  NumReq-1:0] in_gnt_i,     // one-hot grant
    input  axl_xbar_pkg::xbar_hdr_t  [  NumReq-1:0] in_hdr_i,     // queue heads
    input  axl_xbar_pkg::xbar_data_t [NumPorts-1:0] in_data_i,    // ports' head or slot data
    output logic                     [NumPorts-1:0] hold_o,       // data op of port r enters B
    output logic                     [NumPorts-1:0] release_o,    // B's data op of r moves to A
    // Bank side
    output logic                                    out_valid_o,  // request valid
    input  logic                                    out_ready_i,  // bank takes the request
    output axl_pkg::axl_req_t                       out_req_o     // request
);

  import axl_xbar_pkg::*;

  localparam int unsigned HdrW = $bits(xbar_hdr_t);
  localparam int unsigned DataW = $bits(xbar_data_t);

  logic a_full_d, a_full_q;  // output entry occupied
  logic b_full_d, b_full_q;  // skid entry occupied
  logic                     in_fire;
  logic                     a_free;  // output entry empty or emptied in this cycle
  logic                     a_load;  // output entry takes a new request
  logic                     a_from_b;  // the new output request comes from the skid entry
  logic                     b_load;  // skid entry takes the granted request
  logic      [    HdrW-1:0] gnt_hdr;  // header of the granted request
  logic                     gnt_data_op;  // it carries data
  logic      [NumPorts-1:0] head_data_op;  // port's head carries data
  logic      [NumPorts-1:0] gnt_data_src;  // port whose data the granted request carries
  logic      [NumPorts-1:0] b_src_q;  // port whose data the skid entry's request left in its slot
  logic      [NumPorts-1:0] data_sel;  // port whose data A takes now, none for a request without
  logic      [   DataW-1:0] a_data_d;
  logic      [   DataW-1:0] a_data_q;
  logic      [    HdrW-1:0] a_hdr_d;
  logic      [    HdrW-1:0] a_hdr_q;
  logic      [    HdrW-1:0] b_hdr_q;
  // Records of the selected and the skid entry's headers; only their operation is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  xbar_hdr_t                gnt_hdr_s;
  xbar_hdr_t                b_hdr_s;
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

  assign gnt_hdr_s   = xbar_hdr_t'(gnt_hdr);
  assign b_hdr_s     = xbar_hdr_t'(b_hdr_q);
  assign gnt_data_op = op_has_data(gnt_hdr_s.op);

  // Which heads carry data is decoded per port before the grant, so that the data selection
  // waits for the grant only, not for the selected header's operation.
  for (genvar r = 0; r < NumPorts; r++) begin : gen_head_data
    assign head_data_op[r] = op_has_data(in_hdr_i[r].op);
  end
  assign gnt_data_src = in_gnt_i[NumPorts-1:0] & head_data_op;
  assign hold_o       = b_load ? gnt_data_src : '0;
  assign release_o    = a_from_b ? b_src_q : '0;
  assign data_sel     = a_from_b ? b_src_q : gnt_data_src;

  // The data selection: the granted port's (its input or its slot), or, when B moves into A, the
  // slot of B's port; zero for a request without data.
  always_comb begin : p_a_data
    a_data_d = '0;
    for (int unsigned r = 0; r < NumPorts; r++) begin
      a_data_d = a_data_d | (DataW'(in_data_i[r]) & {DataW{data_sel[r]}});
    end
  end

  assign a_hdr_d = a_from_b ? b_hdr_q : gnt_hdr;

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

  // b_src_q drives release_o, which frees a slot: control state, reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      a_full_q <= 1'b0;
      b_full_q <= 1'b0;
      b_src_q  <= '0;
    end else begin
      a_full_q <= a_full_d;
      b_full_q <= b_full_d;
      if (b_load) begin
        b_src_q <= gnt_data_src;
      end else if (a_from_b) begin
        b_src_q <= '0;
      end
    end
  end

  axl_cg_reg #(
      .Width(HdrW)
  ) u_a_hdr (
      .clk_i(clk_i),
      .en_i (a_load),
      .d_i  (a_hdr_d),
      .q_o  (a_hdr_q)
  );

  axl_cg_reg #(
      .Width(HdrW)
  ) u_b_hdr (
      .clk_i(clk_i),
      .en_i (b_load),
      .d_i  (gnt_hdr),
      .q_o  (b_hdr_q)
  );

  axl_cg_reg #(
      .Width(DataW)
  ) u_a_data (
      .clk_i(clk_i),
      .en_i (a_load),
      .d_i  (a_data_d),
      .q_o  (a_data_q)
  );

  assign in_ready_o  = !b_full_q;
  assign out_valid_o = a_full_q;
  assign out_req_o   = join_req(xbar_hdr_t'(a_hdr_q), xbar_data_t'(a_data_q));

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
  `AXL_ASSERT_ONEHOT0(a_b_src_onehot, b_src_q)
  // Only a request of a port carries data; a skid entry without a request holds no slot.
  `AXL_ASSERT_NEVER(a_aux_data, in_valid_i && gnt_data_op && !(|gnt_data_src))
  `AXL_ASSERT_NEVER(a_b_src_empty, !b_full_q && (|b_src_q))
  `AXL_ASSERT(a_b_src_op, b_full_q |-> ((|b_src_q) == op_has_data(b_hdr_s.op)))
  `AXL_ASSERT(a_out_no_data, out_valid_o && !op_has_data(out_req_o.op
                             ) |-> (xbar_data_t'(a_data_q) == '0))
  `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o, out_ready_i, out_req_o)
  `AXL_ASSERT_KNOWN(a_known_ctrl, {in_ready_o, out_valid_o, hold_o, release_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
