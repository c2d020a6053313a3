// Event outputs of one bank: the error records of S4 (tag errors), S5 (data errors, poisoned
// fills, poisoned victims) and the write-back buffer (failed write-backs), their queue and output
// register, and the prefetch training event register.
//
// Error records: up to three new records per cycle (S5 data, write-back, S4 tag, in that order)
// enter a queue of four; one record leaves per cycle, the oldest first, into the output register
// (a new record goes straight to it when the queue is empty). A record that finds the queue full
// is dropped (drop_o) and the next record to leave carries ovf. Tag errors are those of the
// request or scrub step that passed S3 in the previous cycle, registered here for S4.
// Prefetch events: a demand miss (allocation), a demand access merged into a prefetch's MSHR or
// the first demand hit of a prefetched line, taken from the request in S4.
// Latency: err_valid_o one cycle after its source (when the queue is empty); pf_evt_valid_o one
// cycle after S4. Handshakes: none, both outputs are strobes.
`include "axl_assert.svh"

module axl_bank_evt #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned BankIdx = 0,  // index of this bank
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg),
    localparam int unsigned WaySelW = axl_pkg::cfg_way_w(Cfg)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // S3: tag errors of the operation passing S3
    input logic s3_terr_i,  // a tag error to report
    input logic s3_terr_uncorr_i,  // some way's entry is uncorrectable
    input logic [WaySelW-1:0] s3_terr_way_i,  // way in error
    input logic [7:0] s3_terr_syn_i,  // its syndrome
    // S4
    input logic s4_scrub_i,  // S4 holds a scrub step
    input logic [SetW-1:0] s4_set_i,  // set of the S4 operation
    input logic s4_req_i,  // S4 holds a request
    input axl_pkg::axl_op_e s4_op_i,  // its operation
    input logic [axl_pkg::LineAddrW-1:0] s4_line_i,  // its line
    input logic [axl_pkg::PartW-1:0] s4_part_i,  // its partition ID
    input axl_pkg::axl_pf_hint_e s4_pf_hint_i,  // its prefetch hint
    input axl_bank_pkg::axl_bk_act_e s4_act_i,  // its S3 action
    input logic s4_mshr_pf_i,  // it merged into a prefetch's MSHR
    input logic s4_pf_hit_i,  // first demand hit of a prefetched line
    // S5 data errors
    input logic s5_valid_i,  // S5 holds an operation
    input logic s5_req_i,  // it is a request
    // S5 uses the fields of the decision that name the line and the way.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_bank_pkg::axl_bk_dec_t s5_dec_i,  // its decision
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [axl_pkg::LineAddrW-1:0] s5_line_i,  // its line
    input logic [axl_pkg::WordsPerLine-1:0] s5_fpoison_i,  // FILL: words installed poisoned
    input logic rd_err_i,  // the array read of S5 found an error
    input logic rd_uncorr_i,  // it is uncorrectable
    input logic [7:0] rd_syn_i,  // syndrome of the first word in error
    input logic [2:0] rd_word_i,  // that word
    input logic [axl_pkg::WordsPerLine-1:0] line_poison_i,  // uncorrectable words of the line
    // Write-back errors
    input logic wb_err_valid_i,  // a write-back was answered with an error
    input axl_pkg::axl_err_rec_t wb_err_i,  // its record
    // Outputs
    output logic err_valid_o,  // error record
    output axl_pkg::axl_err_rec_t err_o,  // record
    output logic pf_evt_valid_o,  // prefetch training event
    output axl_pkg::axl_pf_event_t pf_evt_o,  // event
    output logic ecc_corr_o,  // a corrected data or tag error record raised (strobe)
    output logic ecc_uncorr_o,  // an uncorrectable one raised (strobe)
    output logic drop_o,  // a record was dropped (queue full)
    output logic held_o  // the queue holds records
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  // Way index at record width.
  function automatic logic [axl_pkg::WayW-1:0] rec_way(logic [WaySelW-1:0] w);
    logic [axl_pkg::WayW-1:0] r;
    r = '0;
    r[WaySelW-1:0] = w;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tag errors seen at S3, reported from S4
  // ---------------------------------------------------------------------------------------------
  logic               terr_q;
  logic               terr_uncorr_q;
  logic [WaySelW-1:0] terr_way_q;
  logic [        7:0] terr_syn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_terr_ctrl
    if (!rst_ni) begin
      terr_q <= 1'b0;
    end else begin
      terr_q <= s3_terr_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_terr_data
    if (s3_terr_i) begin
      terr_uncorr_q <= s3_terr_uncorr_i;
      terr_way_q    <= s3_terr_way_i;
      terr_syn_q    <= s3_terr_syn_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error sources and queue
  // ---------------------------------------------------------------------------------------------
  logic               err_valid_q;
  axl_err_rec_t       err_q;
  logic               err_valid_d;
  axl_err_rec_t       err_d;
  logic               victim_uncorr;  // a victim or cleaned line with uncorrectable words
  logic               fill_poison;  // a FILL installed words that arrived poisoned
  logic         [2:0] fill_word;  // the first of them

  assign victim_uncorr = s5_req_i && s5_dec_i.victim_wb && (line_poison_i != '0);
  assign fill_poison   = s5_valid_i && (s5_dec_i.act == AXL_ACT_FILL) && (s5_fpoison_i != '0);
  always_comb begin : p_fill_word
    fill_word = '0;
    for (int unsigned w = WordsPerLine; w > 0; w--) begin
      if (s5_fpoison_i[w-1]) fill_word = 3'(w - 1);
    end
  end

  // Error sources: S5 data errors (0), write-back errors (1), S4 tag errors (2). Up to three new
  // records per cycle enter a queue of ErrQDepth records in source order; one record leaves per
  // cycle into the output register, the oldest first (a new record goes straight out when the
  // queue is empty). A record that finds the queue full is dropped (drop_o), and the next
  // record to leave after the drop carries ovf.
  localparam int unsigned ErrSrcs = 3;
  localparam int unsigned ErrQDepth = 4;
  localparam int unsigned ErrQIdxW = $clog2(ErrQDepth);
  localparam int unsigned ErrQCntW = $clog2(ErrQDepth + 1);
  localparam logic [ErrQIdxW-1:0] ErrQIdxOne = 1;
  localparam logic [ErrQCntW-1:0] ErrQCntOne = 1;
  logic         [  ErrSrcs-1:0] err_new;
  axl_err_rec_t [  ErrSrcs-1:0] err_new_rec;
  axl_err_rec_t [ErrQDepth-1:0] errq_rec_q;
  logic         [ErrQDepth-1:0] errq_we;
  axl_err_rec_t [ErrQDepth-1:0] errq_wdata;
  logic         [ ErrQIdxW-1:0] errq_rd_q;
  logic         [ ErrQIdxW-1:0] errq_rd_d;
  logic         [ ErrQCntW-1:0] errq_cnt_q;
  logic         [ ErrQCntW-1:0] errq_cnt_d;
  logic                         errq_ovf_q;
  logic                         errq_ovf_d;
  logic                         err_drop;

  always_comb begin : p_err_src
    err_new_rec = '0;
    for (int unsigned k = 0; k < ErrSrcs; k++) err_new_rec[k].bank = BankW'(BankIdx);
    err_new[0] = victim_uncorr || rd_err_i || fill_poison;
    err_new_rec[0].kind = victim_uncorr ? AXL_ERR_WB_UNCORR :
                          rd_err_i ? (rd_uncorr_i ? AXL_ERR_DATA_UNCORR : AXL_ERR_DATA_CORR) :
                          AXL_ERR_MEM_READ;
    err_new_rec[0].src = s5_dec_i.victim_wb ? AXL_ESRC_EVICT :
                         (s5_dec_i.act == AXL_ACT_SCRUB) ? AXL_ESRC_SCRUB :
                         (s5_dec_i.act == AXL_ACT_FILL) ? AXL_ESRC_FILL : AXL_ESRC_ACCESS;
    err_new_rec[0].line = (s5_dec_i.victim_wb || (s5_dec_i.act == AXL_ACT_SCRUB)) ?
                          s5_dec_i.victim_line : s5_line_i;
    err_new_rec[0].way = s5_dec_i.way;
    err_new_rec[0].word = fill_poison ? fill_word : rd_word_i;
    err_new_rec[0].syndrome = rd_err_i ? rd_syn_i : '0;
    // A victim taken from the merge buffer has no syndrome: name its first poisoned word.
    if (victim_uncorr && !rd_err_i) begin
      for (int unsigned w = WordsPerLine; w > 0; w--) begin
        if (line_poison_i[w-1]) err_new_rec[0].word = 3'(w - 1);
      end
    end
    err_new[1] = wb_err_valid_i;
    err_new_rec[1] = wb_err_i;
    err_new_rec[1].src = AXL_ESRC_MEM;
    err_new[2] = terr_q;
    // The dirty bit of an uncorrectable tag entry cannot be trusted: the way may have held a
    // dirty line, which is lost.
    err_new_rec[2].kind = terr_uncorr_q ? AXL_ERR_TAG_LOST : AXL_ERR_TAG_CORR;
    err_new_rec[2].src = s4_scrub_i ? AXL_ESRC_SCRUB : AXL_ESRC_ACCESS;
    err_new_rec[2].line = LineAddrW'(s4_set_i);
    err_new_rec[2].way = rec_way(terr_way_q);
    err_new_rec[2].syndrome = terr_syn_q;
  end

  always_comb begin : p_err_queue
    logic [ErrQCntW-1:0] kept;  // records in the queue after this cycle's departure
    logic [ErrQIdxW-1:0] wr;
    logic                direct;  // the first new record leaves at once
    err_valid_d = (errq_cnt_q != '0) || (err_new != '0);
    err_d       = errq_rec_q[errq_rd_q];
    direct      = (errq_cnt_q == '0);
    kept        = (errq_cnt_q != '0) ? errq_cnt_q - ErrQCntOne : '0;
    errq_rd_d   = (errq_cnt_q != '0) ? errq_rd_q + ErrQIdxOne : errq_rd_q;
    errq_we     = '0;
    errq_wdata  = '0;
    err_drop    = 1'b0;
    wr          = '0;
    for (int unsigned k = 0; k < ErrSrcs; k++) begin
      if (err_new[k]) begin
        if (direct) begin
          direct = 1'b0;
          err_d  = err_new_rec[k];
        end else if (32'(kept) < ErrQDepth) begin
          wr             = errq_rd_d + ErrQIdxW'(kept);
          errq_we[wr]    = 1'b1;
          errq_wdata[wr] = err_new_rec[k];
          kept           = kept + ErrQCntOne;
        end else begin
          err_drop = 1'b1;
        end
      end
    end
    errq_cnt_d = kept;
    err_d.ovf  = errq_ovf_q;
    errq_ovf_d = (errq_ovf_q && !err_valid_d) || err_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_errq_ctrl
    if (!rst_ni) begin
      errq_rd_q  <= '0;
      errq_cnt_q <= '0;
      errq_ovf_q <= 1'b0;
    end else begin
      errq_rd_q  <= errq_rd_d;
      errq_cnt_q <= errq_cnt_d;
      errq_ovf_q <= errq_ovf_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_errq_data
    for (int unsigned e = 0; e < ErrQDepth; e++) begin
      if (errq_we[e]) errq_rec_q[e] <= errq_wdata[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_err_ctrl
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_err_data
    if (err_valid_d) err_q <= err_d;
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;
  assign drop_o      = err_drop;
  assign held_o      = (errq_cnt_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Prefetch events
  // ---------------------------------------------------------------------------------------------
  // Prefetch training events from S4.
  logic          pf_valid_q;
  logic          pf_valid_d;
  axl_pf_event_t pf_q;
  axl_pf_event_t pf_d;
  logic          s4_demand;

  assign s4_demand = (s4_op_i == AXL_OP_READ) || (s4_op_i == AXL_OP_WRITE);

  always_comb begin : p_pf_evt
    pf_d         = '0;
    pf_d.line    = s4_line_i;
    pf_d.part    = s4_part_i;
    pf_d.pf_hint = s4_pf_hint_i;
    pf_valid_d   = 1'b0;
    if (s4_req_i && s4_demand) begin
      if (s4_act_i == AXL_ACT_ALLOC) begin
        pf_valid_d = 1'b1;
        pf_d.kind  = AXL_PFE_DEMAND_MISS;
      end else if (((s4_act_i == AXL_ACT_MERGE_RD) || (s4_act_i == AXL_ACT_MERGE_WR)) &&
                   s4_mshr_pf_i) begin
        pf_valid_d = 1'b1;
        pf_d.kind  = AXL_PFE_INFLIGHT_HIT;
      end else if (s4_pf_hit_i) begin
        pf_valid_d = 1'b1;
        pf_d.kind  = AXL_PFE_PF_HIT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pf_ctrl
    if (!rst_ni) begin
      pf_valid_q <= 1'b0;
    end else begin
      pf_valid_q <= pf_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_pf_data
    if (pf_valid_d) pf_q <= pf_d;
  end

  assign pf_evt_valid_o = pf_valid_q;
  assign pf_evt_o = pf_q;


  // ---------------------------------------------------------------------------------------------
  // Performance-monitor strobes
  // ---------------------------------------------------------------------------------------------
  assign ecc_corr_o = (err_new[0] && (err_new_rec[0].kind == AXL_ERR_DATA_CORR)) ||
                      (err_new[2] && (err_new_rec[2].kind == AXL_ERR_TAG_CORR));
  assign ecc_uncorr_o = (err_new[0] && (err_new_rec[0].kind != AXL_ERR_DATA_CORR)) ||
                        (err_new[2] && (err_new_rec[2].kind != AXL_ERR_TAG_CORR));

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_bank, BankIdx < Cfg.NumBanks, "BankIdx below NumBanks")
  `AXL_ASSERT(a_errq_bound, 32'(errq_cnt_q) <= ErrQDepth)
  `AXL_ASSERT_KNOWN(a_known, {err_valid_o, pf_evt_valid_o, drop_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
