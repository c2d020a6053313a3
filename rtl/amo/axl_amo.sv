// Atomic unit of one bank: the S6 stage of the bank pipeline and the table of atomic misses.
//
// S5 -> S6: an atomic hit (s5_amo_i) registers the 64-bit word of its address in the line read
// at S4 (corrected, or forwarded from the merge buffer), its operands, the word's index and the
// line's {way, line address}; no line is held. S5 itself writes the line into the write merge
// buffer (the bank's S5 merge-buffer write); S6 runs axl_amo_alu and gives the new word
// (s6_word_o at s6_widx_o), which the bank writes into that entry at the end of S6. An atomic
// whose operand word is uncorrectable (s5_poison_i) is not carried into S6: it writes nothing.
// Atomic misses: an atomic that misses allocates an MSHR (alloc_i at S4) and a free entry of a
// table of AmoMiss entries {pend, err, line, resp}; the FILL of its line at S4 (fill_i) ends the
// wait. A failed refill is kept in the entry (err_hit_o for the line in S3, with its response)
// until an atomic of that line commits at S3 (clear_i). At most one entry holds a line, since an
// atomic allocates only when its line has no MSHR and answers with the error when it finds one.
// busy_o: every entry is taken, counting an allocation in S4; then an atomic miss waits.
// Latency: S5 to S6 one cycle; the ALU is combinational in S6. No handshake.
`include "axl_assert.svh"

module axl_amo #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned AmoMiss = axl_bank_pkg::amo_miss_depth(Cfg)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // S5: atomic hit
    input logic s5_amo_i,  // atomic hit in S5
    input logic s5_poison_i,  // its operand word is uncorrectable
    input logic [axl_pkg::LineBits-1:0] s5_line_i,  // line read at S4, corrected
    input logic [axl_pkg::WayW-1:0] s5_way_i,  // its way
    input logic [axl_pkg::LineAddrW-1:0] s5_line_addr_i,  // its line address
    input logic [axl_pkg::OffW-1:0] s5_off_i,  // byte offset of the operand
    input logic [axl_pkg::LineBits-1:0] s5_wdata_i,  // operand at its lanes
    input logic [63:0] s5_cmp_i,  // compare value
    input axl_pkg::axl_amo_op_e s5_op_i,  // operation
    input logic [1:0] s5_size_i,  // log2 of the operand bytes
    input logic s5_be_i,  // big-endian operands
    // S6: result word for the merge buffer
    output logic s6_amo_o,  // S6 holds an atomic result
    output logic [axl_pkg::WayW-1:0] s6_way_o,  // its way
    output logic [axl_pkg::LineAddrW-1:0] s6_line_addr_o,  // its line address
    output logic [axl_bank_pkg::LineWordW-1:0] s6_widx_o,  // word of the line it replaces
    output logic [63:0] s6_word_o,  // the new word
    output logic s6_cmp_eq_o,  // compare matched (observation)
    // Atomic misses
    input logic alloc_i,  // S4: an atomic allocated an MSHR
    input logic [axl_pkg::LineAddrW-1:0] alloc_line_i,  // its line
    input logic fill_i,  // S4: FILL of an MSHR
    input logic [axl_pkg::LineAddrW-1:0] fill_line_i,  // its line
    input axl_pkg::axl_resp_e fill_resp_i,  // its refill response
    input logic [axl_pkg::LineAddrW-1:0] s3_line_i,  // line of the operation in S3
    input logic clear_i,  // S3: an atomic of the S3 line committed
    output logic err_hit_o,  // refill of the S3 line failed
    output axl_pkg::axl_resp_e err_resp_o,  // its response
    output logic pend_o,  // an atomic waits for its install
    output logic busy_o  // no entry left for another atomic miss
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  localparam int unsigned WordW = 64;  // ALU word
  localparam int unsigned IdxW = idx_w(AmoMiss);

  // ---------------------------------------------------------------------------------------------
  // S5 -> S6 registers
  // ---------------------------------------------------------------------------------------------
  logic                 s6_amo_q;
  logic [LineWordW-1:0] s5_word;
  logic [    WordW-1:0] s6_new;

  assign s5_word = s5_off_i[OffW-1:3];

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_s6_ctrl
    if (!rst_ni) begin
      s6_amo_q <= 1'b0;
    end else begin
      s6_amo_q <= s5_amo_i && !s5_poison_i;
    end
  end

  // S6 payload: the ALU's word and command and the address of the result; one clock-gated
  // register group, loaded by an atomic hit.
  typedef struct packed {
    logic [WayW-1:0]      way;
    logic [LineAddrW-1:0] line;
    logic [LineWordW-1:0] word;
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
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(s5_amo_i),
      .d_i(s6_d),
      .q_o(s6_q)
  );

  // ---------------------------------------------------------------------------------------------
  // S6: ALU
  // ---------------------------------------------------------------------------------------------
  axl_amo_alu u_alu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s6_amo_q),
      .op_i    (s6_q.op),
      .size_i  (s6_q.size),
      .offset_i(s6_q.woff),
      .be_i    (s6_q.be),
      .old_i   (s6_q.old),
      .opnd_i  (s6_q.opnd),
      .cmp_i   (s6_q.cmp),
      .new_o   (s6_new),
      .cmp_eq_o(s6_cmp_eq_o)
  );

  assign s6_amo_o       = s6_amo_q;
  assign s6_way_o       = s6_q.way;
  assign s6_line_addr_o = s6_q.line;
  assign s6_widx_o      = s6_q.word;
  assign s6_word_o      = s6_new;

  // ---------------------------------------------------------------------------------------------
  // Atomic misses
  // ---------------------------------------------------------------------------------------------
  logic      [AmoMiss-1:0]                pend_q;
  logic      [AmoMiss-1:0]                err_q;
  logic      [AmoMiss-1:0][LineAddrW-1:0] line_q;
  axl_resp_e [AmoMiss-1:0]                resp_q;
  logic      [AmoMiss-1:0]                fill_hit;  // the FILL of the entry's line
  logic      [AmoMiss-1:0]                s3_hit;  // an error kept for the line of S3
  logic      [AmoMiss-1:0]                alloc_oh;
  logic      [   IdxW-1:0]                free_idx;
  logic                                   free_any;
  logic      [AmoMiss-1:0]                free_vec;

  assign free_vec = ~(pend_q | err_q);

  axl_prio_enc #(
      .N(AmoMiss)
  ) u_free_enc (
      .in_i   (free_vec),
      .idx_o  (free_idx),
      .valid_o(free_any)
  );

  always_comb begin : p_match
    for (int unsigned e = 0; e < AmoMiss; e++) begin
      fill_hit[e] = fill_i && pend_q[e] && (fill_line_i == line_q[e]);
      s3_hit[e]   = err_q[e] && (line_q[e] == s3_line_i);
      alloc_oh[e] = alloc_i && (free_idx == IdxW'(e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_miss_ctrl
    if (!rst_ni) begin
      pend_q <= '0;
      err_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < AmoMiss; e++) begin
        if (alloc_oh[e]) begin
          pend_q[e] <= 1'b1;
          err_q[e]  <= 1'b0;
        end else if (fill_hit[e]) begin
          pend_q[e] <= 1'b0;
          err_q[e]  <= (fill_resp_i != AXL_RESP_OKAY);
        end else if (clear_i && s3_hit[e]) begin
          err_q[e] <= 1'b0;
        end
      end
    end
  end

  // Entry payload: the line, loaded at the allocation; the response, loaded by the FILL.
  for (genvar e = 0; e < AmoMiss; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin : p_miss_data
      if (alloc_oh[e]) line_q[e] <= alloc_line_i;
      if (fill_hit[e]) resp_q[e] <= fill_resp_i;
    end
  end

  // Response of the entry that matches the S3 line (at most one, a_err_onehot): an AND-OR.
  always_comb begin : p_err_resp
    logic [1:0] r;
    r = '0;
    for (int unsigned e = 0; e < AmoMiss; e++) begin
      r = r | (2'(resp_q[e]) & {2{s3_hit[e]}});
    end
    err_resp_o = axl_resp_e'(r);
  end

  assign err_hit_o = |s3_hit;
  assign pend_o    = |pend_q;
  // An allocation in S4 takes the last free entry in the next cycle.
  assign busy_o    = !free_any || (alloc_i && ($countones(free_vec) == 1));

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_depth, (AmoMiss >= 1) && (AmoMiss <= Cfg.NumMshr),
                  "atomic miss table: 1 to NumMshr entries")
  // An atomic allocates only when an entry is free (the S3 check reads busy_o).
  `AXL_ASSERT_NEVER(a_alloc_free, alloc_i && !free_any)
  `AXL_ASSERT_ONEHOT0(a_err_onehot, s3_hit)
  `AXL_ASSERT_ONEHOT0(a_fill_onehot, fill_hit)
  `AXL_ASSERT(a_clear_err, clear_i |-> err_hit_o)
  `AXL_ASSERT_KNOWN(a_known, {s6_amo_q, pend_q, err_q})
`ifndef AXL_ASSERT_OFF
  // At most one entry tracks a line: no allocation of a line that an entry holds.
  logic [AmoMiss-1:0] chk_dup;
  always_comb begin : p_chk_dup
    for (int unsigned e = 0; e < AmoMiss; e++) begin
      chk_dup[e] = alloc_i && (pend_q[e] || err_q[e]) && (line_q[e] == alloc_line_i);
    end
  end
  `AXL_ASSERT(a_alloc_unique, chk_dup == '0)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
