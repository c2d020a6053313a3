// S5 datapath of one bank: the S4-to-S5 registers of a FILL or CRIT (its line, pending-byte
// mask, primary target and poisoned words), the byte merge of a write into the line read at S4
// with its per-word poison, the response record and the write-back push record.
//
// The line read at S4 arrives as base_i (corrected, or taken from the merge buffer) with its
// uncorrectable words in base_poison_i; the write data of a request comes from the write data
// store's S5 register (s5_wd_i). Poison is per 64-bit word: a write leaves it, a whole-word
// write included; a full-line write (one request, every strobe) clears it. A victim or cleaned
// line is pushed with its uncorrectable words poisoned; other pushes (write-around, pending
// bytes of a failed refill) carry requester bytes, which are never poisoned.
// Latency: the FILL/CRIT registers load at the S4 edge (s4_load_i); the rest is combinational
// at S5. Handshakes: none (rsp_push_o and wb_push_o are strobes into their queues).
`include "axl_assert.svh"

module axl_bank_s5 (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low (assertions only)
    input logic test_mode_i,  // scan test mode
    // S4: FILL or CRIT
    input logic s4_load_i,  // S4 holds a FILL or CRIT: load its registers
    input logic [axl_pkg::LineBits-1:0] s4_line_i,  // the MSHR's line buffer
    input logic [axl_pkg::LineBytes-1:0] s4_mask_i,  // its merged-byte mask
    input axl_bank_pkg::axl_bk_tgt_t s4_tgt_i,  // its primary target
    input logic [axl_pkg::WordsPerLine-1:0] s4_poison_i,  // words answered or installed poisoned
    // S5 operation
    input logic s5_valid_i,  // S5 holds an operation
    // S5 uses the response and push fields of the record.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_bank_pkg::axl_bk_op_t s5_op_i,  // the operation
    input axl_bank_pkg::axl_bk_dec_t s5_dec_i,  // its decision (S4 view)
    input axl_bank_pkg::axl_bk_wd_t s5_wd_i,  // its write data (write data store)
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [axl_pkg::LineBits-1:0] base_i,  // line read at S4
    input logic [axl_pkg::WordsPerLine-1:0] base_poison_i,  // its uncorrectable words
    // Outputs
    output logic [axl_pkg::WordsPerLine-1:0] fpoison_o,  // FILL/CRIT: poisoned words
    output logic [axl_pkg::LineBits-1:0] merged_o,  // base_i with the write's bytes
    output logic [axl_pkg::WordsPerLine-1:0] merged_poison_o,  // its poisoned words
    output logic amo_poison_o,  // the atomic's operand word is uncorrectable
    output logic rsp_push_o,  // S5 answers
    output axl_pkg::axl_rsp_t rsp_o,  // the response
    output axl_bank_pkg::axl_bk_wb_push_t wb_push_data_o,  // write-back push record
    output logic [axl_pkg::WordsPerLine-1:0] wb_push_poison_o  // its poisoned words
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  // Byte merge: bytes of `upd` under `strb` replace those of `base`.
  function automatic logic [LineBits-1:0] merge_bytes(
      logic [LineBits-1:0] base, logic [LineBits-1:0] upd, logic [LineBytes-1:0] strb);
    logic [LineBits-1:0] r;
    for (int unsigned by = 0; by < LineBytes; by++) begin
      r[8*by+:8] = strb[by] ? upd[8*by+:8] : base[8*by+:8];
    end
    return r;
  endfunction

  localparam int unsigned FillW = LineBits + LineBytes + unsigned'($bits(
      axl_bk_tgt_t
  )) + WordsPerLine;

  // ---------------------------------------------------------------------------------------------
  // S4 -> S5 registers of a FILL or CRIT: line (pending bytes when a FILL failed), primary
  // target, poisoned words (of the installed line; of the needed words for a CRIT, whose other
  // words may not have arrived). One clock gate for the group.
  // ---------------------------------------------------------------------------------------------
  logic        [    LineBits-1:0] s5_line_q;
  logic        [   LineBytes-1:0] s5_mask_q;
  axl_bk_tgt_t                    s5_tgt_q;
  logic        [WordsPerLine-1:0] s5_fpoison_q;

  axl_cg_reg #(
      .Width(FillW)
  ) u_fill (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (s4_load_i),
      .d_i        ({s4_line_i, s4_mask_i, s4_tgt_i, s4_poison_i}),
      .q_o        ({s5_line_q, s5_mask_q, s5_tgt_q, s5_fpoison_q})
  );

  assign fpoison_o = s5_fpoison_q;

  // ---------------------------------------------------------------------------------------------
  // Write merge
  // ---------------------------------------------------------------------------------------------
  logic [LineAddrW-1:0] s5_line;
  logic [WordsPerLine-1:0] s5_merged_poison;
  logic [LineBits-1:0] s5_merged;
  logic s5_amo_poison;

  assign s5_line = s5_op_i.req.addr[AddrW-1:OffW];
  // Only a write hit merges its bytes; the line of an atomic or of a correction is written as
  // read (the strobes are gated, not the 512 data bits).
  assign s5_merged = merge_bytes(
      base_i, s5_wd_i.wdata, s5_wd_i.wstrb & {LineBytes{s5_dec_i.act == AXL_ACT_WR_HIT}}
  );

  // Poison is per 64-bit word and judged per request (architecture, "Poison and error
  // containment"): a write leaves every poisoned word poisoned, a whole-word write included;
  // only a full-line write (every strobe of the request, the record's full_line bit) replaces
  // the line and clears it (cache and scratchpad alike).
  always_comb begin : p_merge_poison
    s5_merged_poison = base_poison_i & ~{WordsPerLine{s5_op_i.req.full_line}};
  end

  assign merged_o = s5_merged;
  assign merged_poison_o = s5_merged_poison;
  assign s5_amo_poison = base_poison_i[s5_op_i.req.addr[OffW-1:3]];
  assign amo_poison_o = s5_amo_poison;

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_rsp
    rsp_push_o = s5_valid_i && s5_dec_i.rsp;
    rsp_o      = '0;
    rsp_o.src  = s5_op_i.req.src;
    rsp_o.tag  = s5_op_i.req.tag;
    rsp_o.op   = s5_op_i.req.op;
    rsp_o.resp = s5_dec_i.rsp_resp;
    // Uncorrectable or poisoned words are named in rsp.poison; the response code is the line's
    // own (an atomic whose operand word is poisoned writes nothing and answers SLVERR).
    if (s5_dec_i.act == AXL_ACT_RD_HIT) begin
      rsp_o.resp   = AXL_RESP_OKAY;
      rsp_o.rdata  = base_i;
      rsp_o.poison = base_poison_i;
    end else if (s5_dec_i.act == AXL_ACT_AMO) begin
      rsp_o.resp   = s5_amo_poison ? AXL_RESP_SLVERR : AXL_RESP_OKAY;
      rsp_o.rdata  = base_i;
      rsp_o.poison = base_poison_i;
    end else if (s5_dec_i.act == AXL_ACT_TGT) begin
      if (s5_dec_i.rsp_resp == AXL_RESP_OKAY) begin
        rsp_o.rdata  = base_i;
        rsp_o.poison = base_poison_i;
      end
    end else if ((s5_dec_i.act == AXL_ACT_FILL) || (s5_dec_i.act == AXL_ACT_CRIT)) begin
      rsp_o.src = s5_tgt_q.src;
      rsp_o.tag = s5_tgt_q.tag;
      rsp_o.op  = s5_tgt_q.is_pf ? AXL_OP_PREFETCH : AXL_OP_READ;
      if (!s5_tgt_q.is_pf && (s5_dec_i.rsp_resp == AXL_RESP_OKAY)) begin
        rsp_o.rdata  = s5_line_q;
        rsp_o.poison = s5_fpoison_q;
      end
    end

    // Exclusive outcome (the primary target's for a FILL or CRIT) and prefetch drop.
    rsp_o.exokay  = ((s5_dec_i.act == AXL_ACT_FILL) || (s5_dec_i.act == AXL_ACT_CRIT)) ?
        s5_tgt_q.exokay : s5_dec_i.exokay;
    rsp_o.pf_drop = s5_dec_i.pf_drop;
  end

  // ---------------------------------------------------------------------------------------------
  // Write-back push
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_wb_push
    wb_push_data_o = '0;
    if ((s5_dec_i.act == AXL_ACT_ALLOC) || (s5_dec_i.act == AXL_ACT_MAINT)) begin
      wb_push_data_o.line = s5_dec_i.victim_line;
      wb_push_data_o.data = base_i;
      wb_push_data_o.strb = '1;
      // A clean is answered when this write-back is acknowledged.
      wb_push_data_o.rsp  = (s5_dec_i.act == AXL_ACT_MAINT);
      wb_push_data_o.tag  = s5_op_i.req.tag;
      wb_push_data_o.op   = s5_op_i.req.op;
    end else if (s5_dec_i.act == AXL_ACT_FILL) begin
      wb_push_data_o.line = s5_line;
      wb_push_data_o.data = s5_line_q;
      wb_push_data_o.strb = s5_mask_q;
    end else begin
      wb_push_data_o.line = s5_line;
      wb_push_data_o.data = s5_wd_i.wdata;
      wb_push_data_o.strb = s5_wd_i.wstrb;
    end
  end

  // A victim or cleaned line goes to memory with its uncorrectable words marked poisoned; the
  // other pushes carry requester or pending write bytes, which are never poisoned.
  assign wb_push_poison_o = ((s5_dec_i.act == AXL_ACT_ALLOC) || (s5_dec_i.act == AXL_ACT_MAINT)) ?
                            base_poison_i : '0;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  // A FILL or CRIT answer and a write-back of a failed FILL use the registers loaded by it.
  `AXL_ASSERT(
      a_fill_loaded,
      s5_valid_i && ((s5_dec_i.act == AXL_ACT_FILL) || (s5_dec_i.act == AXL_ACT_CRIT)) |-> $past
      (s4_load_i))
  `AXL_ASSERT_KNOWN(a_known, rsp_push_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
