// Atomic unit of one bank: the S6 stage of the bank pipeline and the tracking of an atomic miss.
//
// S5 -> S6: an atomic hit (s5_amo_i) registers the line it read at S4 (corrected, or forwarded
// from the merge buffer), the 64-bit word of its address and its operands; a line read with a
// corrected single-bit error (s5_fix_i) registers the line only. S6: axl_amo_alu computes the
// new word; s6_data_o is the line with that word (atomic) or the corrected line (fix), which the
// bank writes into the write merge buffer at the end of S6. An atomic on an uncorrectable line
// (s5_poison_i) is not carried into S6: it writes nothing.
// Atomic miss: an atomic that misses allocates an MSHR (alloc_i at S4) and waits in the request
// window; the FILL of that line at S4 (fill_i) ends the wait. A failed refill is kept (err_hit_o
// for the line in S3, with its response) until the replayed atomic takes it (clear_i). Only the
// oldest request waits this way, so one register suffices.
// Latency: S5 to S6 one cycle; the ALU is combinational in S6. No handshake.
`include "axl_assert.svh"

module axl_amo (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // S5: atomic hit or line to correct
    input logic s5_amo_i,  // atomic hit in S5
    input logic s5_poison_i,  // its line is uncorrectable
    input logic s5_fix_i,  // line with a corrected error in S5
    input logic [axl_pkg::LineBits-1:0] s5_line_i,  // line read at S4, corrected
    input logic [axl_pkg::WayW-1:0] s5_way_i,  // its way
    input logic [axl_pkg::LineAddrW-1:0] s5_line_addr_i,  // its line address
    input logic [axl_pkg::OffW-1:0] s5_off_i,  // atomic: byte offset of the operand
    input logic [axl_pkg::LineBits-1:0] s5_wdata_i,  // atomic: operand at its lanes
    input logic [63:0] s5_cmp_i,  // atomic: compare value
    input axl_pkg::axl_amo_op_e s5_op_i,  // atomic: operation
    input logic [1:0] s5_size_i,  // atomic: log2 of the operand bytes
    input logic s5_be_i,  // atomic: big-endian operands
    // S6: line for the merge buffer
    output logic s6_amo_o,  // S6 holds an atomic result
    output logic s6_fix_o,  // S6 holds a corrected line
    output logic [axl_pkg::WayW-1:0] s6_way_o,  // its way
    output logic [axl_pkg::LineAddrW-1:0] s6_line_addr_o,  // its line address
    output logic [axl_pkg::LineBits-1:0] s6_data_o,  // line with the result, or corrected
    output logic s6_cmp_eq_o,  // compare matched (observation)
    // Atomic miss
    input logic alloc_i,  // S4: an atomic allocated an MSHR
    input logic [axl_pkg::LineAddrW-1:0] alloc_line_i,  // its line
    input logic fill_i,  // S4: FILL of an MSHR
    input logic [axl_pkg::LineAddrW-1:0] fill_line_i,  // its line
    input axl_pkg::axl_resp_e fill_resp_i,  // its refill response
    input logic [axl_pkg::LineAddrW-1:0] s3_line_i,  // line of the operation in S3
    input logic clear_i,  // S3: the atomic took the error
    output logic err_hit_o,  // refill of the S3 line failed
    output axl_pkg::axl_resp_e err_resp_o,  // its response
    output logic pend_o  // an atomic waits for its install
);

  import axl_pkg::*;

  localparam int unsigned WordW = 64;  // ALU word
  localparam int unsigned WordSelW = $clog2(LineBits / WordW);  // word index in the line

  // ---------------------------------------------------------------------------------------------
  // S5 -> S6 registers
  // ---------------------------------------------------------------------------------------------
  logic                        s6_amo_q;
  logic                        s6_fix_q;
  logic        [ LineBits-1:0] s6_base_q;
  logic        [     WayW-1:0] s6_way_q;
  logic        [LineAddrW-1:0] s6_line_q;
  logic        [ WordSelW-1:0] s6_word_q;
  logic        [    WordW-1:0] s6_old_q;
  logic        [    WordW-1:0] s6_opnd_q;
  logic        [    WordW-1:0] s6_cmp_q;
  axl_amo_op_e                 s6_op_q;
  logic        [          1:0] s6_size_q;
  logic                        s6_be_q;
  logic        [          2:0] s6_woff_q;  // byte offset in the word
  logic        [ WordSelW-1:0] s5_word;
  logic        [    WordW-1:0] s6_new;
  logic        [ LineBits-1:0] s6_result;

  assign s5_word = s5_off_i[OffW-1:3];

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_s6_ctrl
    if (!rst_ni) begin
      s6_amo_q <= 1'b0;
      s6_fix_q <= 1'b0;
    end else begin
      s6_amo_q <= s5_amo_i && !s5_poison_i;
      s6_fix_q <= s5_fix_i;
    end
  end

  // S6 payload: one clock-gated register group, loaded by an atomic hit or a line to correct.
  typedef struct packed {
    logic [LineBits-1:0]  base;
    logic [WayW-1:0]      way;
    logic [LineAddrW-1:0] line;
    logic [WordSelW-1:0]  word;
    logic [WordW-1:0]     old;
    logic [WordW-1:0]     opnd;
    logic [WordW-1:0]     cmp;
    axl_amo_op_e          op;
    logic [1:0]           size;
    logic                 be;
    logic [2:0]           woff;
  } s6_pay_t;

  s6_pay_t s6_d;
  s6_pay_t s6_q;

  assign s6_d.base = s5_line_i;
  assign s6_d.way  = s5_way_i;
  assign s6_d.line = s5_line_addr_i;
  assign s6_d.word = s5_word;
  assign s6_d.old  = s5_line_i[{s5_word, 6'd0}+:WordW];
  assign s6_d.opnd = s5_wdata_i[{s5_word, 6'd0}+:WordW];
  assign s6_d.cmp  = s5_cmp_i;
  assign s6_d.op   = s5_op_i;
  assign s6_d.size = s5_size_i;
  assign s6_d.be   = s5_be_i;
  assign s6_d.woff = s5_off_i[2:0];

  axl_cg_reg #(
      .Width($bits(s6_pay_t))
  ) u_s6_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (s5_amo_i || s5_fix_i),
      .d_i        (s6_d),
      .q_o        (s6_q)
  );

  assign s6_base_q = s6_q.base;
  assign s6_way_q  = s6_q.way;
  assign s6_line_q = s6_q.line;
  assign s6_word_q = s6_q.word;
  assign s6_old_q  = s6_q.old;
  assign s6_opnd_q = s6_q.opnd;
  assign s6_cmp_q  = s6_q.cmp;
  assign s6_op_q   = s6_q.op;
  assign s6_size_q = s6_q.size;
  assign s6_be_q   = s6_q.be;
  assign s6_woff_q = s6_q.woff;

  // ---------------------------------------------------------------------------------------------
  // S6: ALU and result line
  // ---------------------------------------------------------------------------------------------
  axl_amo_alu u_alu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s6_amo_q),
      .op_i    (s6_op_q),
      .size_i  (s6_size_q),
      .offset_i(s6_woff_q),
      .be_i    (s6_be_q),
      .old_i   (s6_old_q),
      .opnd_i  (s6_opnd_q),
      .cmp_i   (s6_cmp_q),
      .new_o   (s6_new),
      .cmp_eq_o(s6_cmp_eq_o)
  );

  always_comb begin : p_s6_result
    s6_result                           = s6_base_q;
    s6_result[{s6_word_q, 6'd0}+:WordW] = s6_new;
  end

  assign s6_amo_o       = s6_amo_q;
  assign s6_fix_o       = s6_fix_q;
  assign s6_way_o       = s6_way_q;
  assign s6_line_addr_o = s6_line_q;
  assign s6_data_o      = s6_amo_q ? s6_result : s6_base_q;

  // ---------------------------------------------------------------------------------------------
  // Atomic miss
  // ---------------------------------------------------------------------------------------------
  logic                      pend_q;
  logic      [LineAddrW-1:0] line_q;
  logic                      err_q;
  axl_resp_e                 err_resp_q;
  logic                      fill_hit;

  assign fill_hit = fill_i && pend_q && (fill_line_i == line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_miss_ctrl
    if (!rst_ni) begin
      pend_q <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      if (alloc_i) begin
        pend_q <= 1'b1;
        err_q  <= 1'b0;
      end else if (fill_hit) begin
        pend_q <= 1'b0;
        err_q  <= (fill_resp_i != AXL_RESP_OKAY);
      end else if (clear_i) begin
        err_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_miss_data
    if (alloc_i) line_q <= alloc_line_i;
    if (fill_hit) err_resp_q <= fill_resp_i;
  end

  assign err_hit_o  = err_q && (line_q == s3_line_i);
  assign err_resp_o = err_resp_q;
  assign pend_o     = pend_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_NEVER(a_amo_and_fix, s5_amo_i && s5_fix_i)
  // Only the oldest request can wait for the install of its atomic miss.
  `AXL_ASSERT_NEVER(a_miss_single, alloc_i && pend_q)
  `AXL_ASSERT(a_clear_err, clear_i |-> err_hit_o)
  `AXL_ASSERT_KNOWN(a_known, {s6_amo_q, s6_fix_q, pend_q, err_q})
  /* verilator lint_on SYNCASYNCNET */

endmodule
