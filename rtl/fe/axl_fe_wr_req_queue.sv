// Line request queue of the port front end's write path: the headers (commands) of assembled
// write and atomic line requests in a two-entry FIFO toward the request multiplexer, and their
// data parts in a three-entry payload store, read onto the request when it leaves the front
// end.
//
// Requests leave in push order, so the oldest payload entry is that of the oldest write request
// in the multiplexer's register. A payload lives three cycles at least (push, request register
// load, req_o), so three entries sustain one line request per cycle.
// Latency: a pushed header is at req_o in the next cycle (registered FIFO); the payload of the
// oldest request not yet sent is at pay_o from its push on.
// Handshakes: push_i only while in_ready_o (a free payload entry and room in the header FIFO,
// both from flops); req valid/ready; pay_pop_i when the oldest request leaves the front end.
`include "axl_assert.svh"

module axl_fe_wr_req_queue (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, active low
    input logic test_mode_i,  // scan test mode
    // Assembled line requests
    output logic in_ready_o,  // a request may be pushed
    input logic push_i,  // push a request
    input axl_pkg::axl_req_t req_i,  // the request
    // Headers toward the request multiplexer, and the payload of the oldest request not yet sent
    output logic req_valid_o,  // line request valid
    input logic req_ready_i,  // taken by the mux
    output axl_pkg::axl_req_cmd_t req_o,  // line request header
    output axl_pkg::axl_req_data_t pay_o,  // payload of the oldest request not yet sent
    input logic pay_pop_i  // that request leaves the front end
);

  localparam int unsigned ReqQueueDepth = 2;  // assembled line request headers
  localparam int unsigned PayDepth = 3;  // payloads of requests pushed and not yet sent
  localparam int unsigned PayPtrW = axl_pkg::idx_w(PayDepth);
  localparam int unsigned PayCntW = $clog2(PayDepth + 1);
  localparam logic [PayPtrW-1:0] PayLast = PayPtrW'(PayDepth - 1);
  localparam logic [PayPtrW-1:0] PayPtrOne = 1;
  localparam logic [PayCntW-1:0] PayCntOne = PayCntW'(1'b1);

  logic hdr_in_ready;
  logic [$clog2(ReqQueueDepth+1)-1:0] hdr_count;  // entries in the header FIFO
  logic [PayPtrW-1:0] pay_wr_d, pay_wr_q;  // entry of the next push
  logic [PayPtrW-1:0] pay_rd_d, pay_rd_q;  // entry of the oldest request not yet sent
  logic [PayCntW-1:0] pay_cnt_d, pay_cnt_q;  // entries in use
  axl_pkg::axl_req_data_t pay_q[PayDepth];

  axl_fifo #(
      .Width      ($bits(axl_pkg::axl_req_cmd_t)),
      .Depth      (ReqQueueDepth),
      .FallThrough(1'b0)
  ) u_req_queue (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (axl_pkg::req_cmd(req_i)),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (req_o),
      .count_o    (hdr_count)
  );

  assign in_ready_o = (pay_cnt_q != PayCntW'(PayDepth)) && hdr_in_ready;

  always_comb begin : p_pay_ptr
    pay_wr_d  = pay_wr_q;
    pay_rd_d  = pay_rd_q;
    pay_cnt_d = pay_cnt_q;
    if (push_i) pay_wr_d = (pay_wr_q == PayLast) ? '0 : pay_wr_q + PayPtrOne;
    if (pay_pop_i) pay_rd_d = (pay_rd_q == PayLast) ? '0 : pay_rd_q + PayPtrOne;
    if (push_i && !pay_pop_i) begin
      pay_cnt_d = pay_cnt_q + PayCntOne;
    end else if (pay_pop_i && !push_i) begin
      pay_cnt_d = pay_cnt_q - PayCntOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      pay_wr_q  <= '0;
      pay_rd_q  <= '0;
      pay_cnt_q <= '0;
    end else begin
      pay_wr_q  <= pay_wr_d;
      pay_rd_q  <= pay_rd_d;
      pay_cnt_q <= pay_cnt_d;
    end
  end

  // One clock-gated group per payload entry, written only by its push.
  for (genvar e = 0; e < PayDepth; e++) begin : gen_pay
    axl_cg_reg #(
        .Width($bits(axl_pkg::axl_req_data_t))
    ) u_pay (
        .clk_i(clk_i),
        .test_mode_i(test_mode_i),
        .en_i(push_i && (pay_wr_q == PayPtrW'(unsigned'(e)))),
        .d_i(axl_pkg::req_data(req_i)),
        .q_o(pay_q[e])
    );
  end

  assign pay_o = pay_q[pay_rd_q];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_NEVER(a_req_overflow, push_i && !in_ready_o)
  // Every header in the FIFO has its payload entry; a payload leaves only with its request.
  `AXL_ASSERT(a_pay_hdr, 32'(hdr_count) <= 32'(pay_cnt_q))
  `AXL_ASSERT(a_pay_bound, 32'(pay_cnt_q) <= PayDepth)
  `AXL_ASSERT_NEVER(a_pay_underflow, pay_pop_i && (pay_cnt_q == '0))
  `AXL_ASSERT_HANDSHAKE(a_req_hs, req_valid_o, req_ready_i, req_o)
  `AXL_ASSERT_KNOWN(a_known, {in_ready_o, req_valid_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
