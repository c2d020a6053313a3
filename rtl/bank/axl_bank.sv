// Cache bank: five-stage pipeline (S1 arbitrate, S2 tag read, S3 tag check and decision, S4 data
// access, S5 respond) with tag and data arrays under SECDED, request window with hazard replay,
// write merge buffer, MSHR file, pseudo-LRU replacement with partition masks, write-back buffer,
// atomic unit (S6: ALU and result write into the merge buffer), scratchpad and maintenance
// operations, in-place ECC correction and patrol scrubber, wait table of parked requests,
// exclusive reservation table at S3, write data store (the data of writes and atomics, held by
// index in the request records). doc/bank.rst describes every stage, queue, hazard and race.
// Latency: a read hit accepted on req_i in cycle c is on rsp_valid_o in cycle c + 5.
// Throughput: one request per cycle; one line read or written per cycle in the data array.
// A read miss is answered from the MSHR's line buffer once its needed words have arrived (CRIT,
// issued in the cycle of the completing fill beat; it goes from S1 to S4 when S3 is empty).
// Handshakes: req, rsp, refill, wb are valid/ready; fill_beat, wb_ack, err, pf_evt, pmu_evt are
// strobes (no ready).
// Reset: a sweep clears the tags and zeroes the data of every {set, way} (Sets * Ways cycles);
// req_ready_o stays low meanwhile.
`include "axl_assert.svh"

module axl_bank #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned BankIdx = 0  // index of this bank
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Requests from the crossbar
    input logic req_valid_i,  // request
    output logic req_ready_o,  // request accepted
    input axl_pkg::axl_req_t req_i,  // request payload
    // Responses to the crossbar
    output logic rsp_valid_o,  // response
    input logic rsp_ready_i,  // response taken
    output axl_pkg::axl_rsp_t rsp_o,  // response payload
    // Memory side: refills, fills, write-backs
    output logic refill_valid_o,  // refill read request
    input logic refill_ready_i,  // refill taken
    output axl_pkg::axl_refill_req_t refill_o,  // line, critical offset, MSHR
    input logic fill_beat_valid_i,  // refill beat (always taken)
    input axl_pkg::axl_fill_beat_t fill_beat_i,  // MSHR, position, data, poison, response, last
    output logic wb_valid_o,  // write-back request
    input logic wb_ready_i,  // write-back taken
    output axl_pkg::axl_wb_req_t wb_o,  // line, entry, data, strobes
    input logic wb_ack_valid_i,  // write-back acknowledged
    input axl_pkg::axl_wb_ack_t wb_ack_i,  // entry, response
    // Prefetcher
    output logic pf_evt_valid_o,  // prefetch training event
    output axl_pkg::axl_pf_event_t pf_evt_o,  // event
    output logic [axl_pkg::MshrIdxW:0] mshr_free_o,  // free MSHR entries
    // Performance monitor
    output axl_pkg::axl_pmu_evt_t pmu_evt_o,  // events of this bank (registered strobes)
    // Errors
    output logic err_valid_o,  // error record
    output axl_pkg::axl_err_rec_t err_o,  // record
    // Error injection (register block, broadcast to every bank)
    input axl_pkg::axl_inj_t inj_i,  // command; acted on when inj_i.bank is BankIdx
    output logic inj_done_o,  // the armed injection was performed (strobe)
    // Configuration and status
    input axl_pkg::axl_csr_t csr_i,  // partition and scratchpad ways
    // Maintenance engine: range of a filtered range walk (requests with range_match)
    input axl_pkg::axl_mnt_range_t mnt_range_i,  // bounds, stable while such requests are out
    output logic idle_o  // nothing in flight
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned SetW = cfg_set_w(Cfg);
  localparam int unsigned WaySelW = cfg_way_w(Cfg);
  localparam int unsigned SetLo = cfg_bank_sel_w(Cfg);
  localparam int unsigned MshrCntW = $clog2(NumMshr + 1);
  localparam int unsigned WbCntW = $clog2(Cfg.NumWb + 1);
  localparam int unsigned WmbDepth = wmb_depth(Cfg);
  localparam int unsigned WmbCntW = $clog2(WmbDepth + 1);
  localparam int unsigned RspCntW = $clog2(RspDepth + 1);
  localparam int unsigned FqCntW = $clog2(NumMshr + 1);

  // Field extraction: each function reads only some bits of its argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_of(logic [AddrW-1:0] addr);
    return addr[OffW+SetLo+:SetW];
  endfunction

  function automatic logic [LineAddrW-1:0] line_of(logic [AddrW-1:0] addr);
    return addr[AddrW-1:OffW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // =============================================================================================
  // Declarations shared across stages
  // =============================================================================================
  // S1
  logic                          s1_valid;
  logic                          s1_is_req;
  axl_bk_op_t                    s1_op;
  logic       [    MshrIdxW-1:0] s1_mshr;
  logic       [   LineAddrW-1:0] s1_mshr_line;
  logic                          sweep_en;
  logic       [        SetW-1:0] sweep_set;
  logic       [SetW+WaySelW-1:0] sweep_addr;
  // Scrubber
  logic                          sc_valid;
  logic       [        SetW-1:0] sc_set;
  logic       [     WaySelW-1:0] sc_way;
  logic                          sc_take;
  logic                          sc_urgent;
  logic                          sc_done;
  logic                          win_empty;
  logic                          tgt_empty;
  logic                          si_take;
  // Stage registers
  logic s2_valid_q, s3_valid_q, s4_valid_q, s5_valid_q;
  logic                    s4_valid_d;
  // Data-array port of the operation entering S4 (decided at S3)
  logic                    nx_rd;
  logic                    nx_fill;
  logic [SetW+WaySelW-1:0] nx_addr;
  axl_bk_op_t s2_op_q, s3_op_q, s4_op_q;
  axl_bk_dec_t                             s4_dec_q;
  // S5 uses only the fields of the records that concern the response and the pushes.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_bk_op_t                              s5_op_q;
  axl_bk_dec_t                             s5_dec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    s6_upd_q;
  logic            [             SetW-1:0] s6_set_q;
  // Effective way of the operation in S4, at record width; bits above the way count are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    axl_pkg::WayW-1:0] s4_way;
  /* verilator lint_on UNUSEDSIGNAL */
  // S3
  logic                                    squash;
  logic                                    squash_wait;
  // Wait table
  logic                                    squash_pipe;  // kills S2 and S1, rewinds window
  logic                                    park;  // the request in S3 is parked
  logic                                    hold;  // it waits in the window (table full)
  logic                                    win_commit;  // the window's oldest leaves it
  logic                                    s3_replay;  // S3 holds a replay
  axl_bk_wake_t                            wake;
  logic                                    wt_behind;
  logic                                    wt_room;
  logic                                    rp_valid;
  logic            [         WaitIdxW-1:0] rp_idx;
  axl_bk_req_t                             rp_req;
  axl_resp_e                               rp_resp;
  logic                                    rp_take;
  logic                                    wt_empty;
  logic                                    wt_free_evt;
  logic                                    keep;
  logic                                    fill_drop;  // FILL at S3 waits for a write-back entry
  logic                                    m_fill_pend;  // MSHR of the FILL in S3 holds bytes
  // Way reserved by that MSHR, at record width; bits above the way count are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    axl_pkg::WayW-1:0] m_fill_way;  // way reserved by that MSHR
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    commit;
  axl_bk_dec_t                             s3_dec;
  // Fill queue (MSHR index and response of each completed refill)
  logic                                    fq_valid;
  axl_bk_fq_t                              fq_head;
  axl_bk_fq_t                              fq_in;
  logic                                    fq_pop;
  logic            [           FqCntW-1:0] fq_count;
  logic                                    fq_in_ready;
  // Critical-beat responses
  logic                                    m_crit_valid;
  logic            [axl_pkg::MshrIdxW-1:0] m_crit_idx;
  logic                                    crit_take;
  logic            [          NumMshr-1:0] m_crit_pend;
  logic            [     WordsPerLine-1:0] m_inst_poison;
  logic            [     WordsPerLine-1:0] m_inst_need;
  axl_resp_e                               m_inst_rresp;
  logic                                    m_inst_crit;
  // Tag lookup at S3
  axl_bk_tag_t     [             Ways-1:0] t_ent;
  logic            [             Ways-1:0] t_hit;
  logic            [          WaySelW-1:0] t_hit_way;
  logic                                    t_hit_any;
  logic                                    t_err_any;
  logic            [             Ways-1:0] t_uncorr;
  logic            [          WaySelW-1:0] t_err_way;
  logic            [                  7:0] t_err_syn;
  logic                                    tag_blocked;
  logic            [             SetW-1:0] tag_land_set;
  // MSHR
  logic            [          NumMshr-1:0] m_lk_hit;
  logic            [             Ways-1:0] m_lk_resv;
  logic            [         MshrIdxW-1:0] m_st_idx;
  logic                                    m_st_full;
  logic                                    m_st_has_rd;
  logic                                    m_st_pf;
  logic            [         MshrCntW-1:0] m_free;
  logic                                    m_si_valid;
  logic            [         MshrIdxW-1:0] m_si_idx;
  logic            [        LineAddrW-1:0] m_inst_line;
  logic            [    axl_pkg::WayW-1:0] m_inst_way;
  logic            [            PartW-1:0] m_inst_part;
  logic                                    m_inst_pf;
  logic            [         LineBits-1:0] m_inst_pdata;
  logic            [        LineBytes-1:0] m_inst_pmask;
  axl_bk_tgt_t     [           MaxTgt-1:0] m_inst_tgt;
  logic            [          TgtCntW-1:0] m_inst_cnt;
  logic            [          NumMshr-1:0] m_valid;
  logic            [          NumMshr-1:0] m_sent;
  // Write-back buffer
  logic            [           WbCntW-1:0] wb_free;
  logic            [            MaxWb-1:0] wb_lk_match;
  logic            [            MaxWb-1:0] wb_pend;
  logic            [            MaxWb-1:0] wb_handover;
  logic                                    wb_lk_busy;
  logic                                    wb_sync_busy;
  logic                                    wb_empty;
  logic                                    wb_free_evt;
  logic                                    wb_err_valid;
  axl_err_rec_t                            wb_err;
  logic                                    wb_push;
  axl_bk_wb_push_t                         wb_push_data;
  logic                                    wb_mrsp_valid;
  axl_bk_mrsp_t                            wb_mrsp;
  logic                                    wb_mrsp_take;
  // Replacement
  logic            [             Ways-1:0] r_cand;
  logic            [             Ways-1:0] r_invalid;
  logic            [          WaySelW-1:0] r_victim;
  logic                                    r_victim_ok;
  // Data array and merge buffer
  logic            [         LineBits-1:0] d_base;
  logic            [     WordsPerLine-1:0] d_base_poison;
  logic                                    d_fwd;
  logic                                    d_uncorr;
  logic            [     WordsPerLine-1:0] d_uncorr_w;
  logic                                    d_err;
  logic            [                  7:0] d_syn;
  logic                                    d_fix;
  logic            [                  2:0] d_word;
  logic                                    d_drain;
  logic            [          WmbCntW-1:0] wmb_count;
  logic                                    wmb_free_evt;
  // Response queue
  logic                                    rspq_push;
  axl_rsp_t                                rspq_data;
  logic            [          RspCntW-1:0] rspq_count;
  logic                                    rspq_ready;

  // Write data store
  logic            [          WdsIdxW-1:0] wds_idx;  // entry for a request accepted now
  logic                                    wds_alloc;
  // The compare value is used at S5 only.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_bk_wd_t                              s4_wd;  // data of the S4 request (RAM output)
  /* verilator lint_on UNUSEDSIGNAL */
  axl_bk_wd_t                              s5_wd;  // data of the S5 request (S5 register)
  logic                                    wds_empty;
  logic                                    s4_wd_q;  // the S4 request committed with data
  logic                                    s5_wd_q;  // the S5 request committed with data

  // =============================================================================================
  // S1: front (window, target sequencer, sweep, arbitration)
  // =============================================================================================
  logic            [                  2:0] inflight;  // operations in S2 to S5
  logic                                    rsp_room;
  logic                                    fill_busy;
  logic                                    res_evt;

  assign inflight = 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q) + 3'(s5_valid_q);
  assign rsp_room = (32'(rspq_count) + 32'(inflight) + 1) <= RspDepth;
  assign fill_busy = (s2_valid_q && (s2_op_q.kind == AXL_BK_FILL)) ||
                     (s3_valid_q && (s3_op_q.kind == AXL_BK_FILL)) ||
                     (s4_valid_q && (s4_op_q.kind == AXL_BK_FILL));
  assign res_evt = (s4_valid_q && (s4_op_q.kind == AXL_BK_FILL)) || wb_free_evt || wmb_free_evt ||
                   wt_free_evt;

  axl_bank_front #(
      .Cfg(Cfg)
  ) u_front (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_mode_i(test_mode_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i(bk_req(req_i, wds_idx)),
      .fq_valid_i(fq_valid),
      .fq_mshr_i(fq_head.mshr),
      .fq_resp_i(fq_head.resp),
      .fq_crit_pend_i(m_crit_pend[fq_head.mshr[idx_w(NumMshr)-1:0]]),
      .crit_valid_i(m_crit_valid),
      .crit_mshr_i(m_crit_idx),
      .crit_take_o(crit_take),
      .si_valid_i(m_si_valid),
      .si_idx_i(m_si_idx),
      .si_take_o(si_take),
      .s1_mshr_o(s1_mshr),
      .s1_mshr_line_i(s1_mshr_line),
      .fill_busy_i(fill_busy),
      .rsp_room_i(rsp_room),
      .mrsp_valid_i(wb_mrsp_valid),
      .mrsp_i(wb_mrsp),
      .mrsp_take_o(wb_mrsp_take),
      .force_bubble_i(32'(wmb_count) >= WmbDepth - 1),
      .tag_blocked_i(tag_blocked),
      .tag_land_set_i(tag_land_set),
      .s2_amo_i(s2_valid_q && (s2_op_q.kind == AXL_BK_REQ) && (s2_op_q.req.op == AXL_OP_ATOMIC)),
      .rp_valid_i(rp_valid),
      .rp_idx_i(rp_idx),
      .rp_req_i(rp_req),
      .rp_resp_i(rp_resp),
      .rp_take_o(rp_take),
      .scrub_valid_i(sc_valid),
      .scrub_set_i(sc_set),
      .scrub_way_i(sc_way),
      .scrub_urgent_i(sc_urgent),
      .scrub_take_o(sc_take),
      .s3_commit_i(win_commit),
      .s3_squash_i(squash_pipe),
      .s3_wait_i(hold),
      .res_evt_i(res_evt),
      .tl_valid_i(s4_valid_q && (s4_op_q.kind == AXL_BK_FILL) && (m_inst_cnt > 1)),
      .tl_tgt_i(m_inst_tgt),
      .tl_cnt_i(m_inst_cnt),
      .tl_line_i(m_inst_line),
      .tl_way_i(m_inst_way),
      .tl_resp_i(s4_op_q.resp),
      .s1_valid_o(s1_valid),
      .s1_op_o(s1_op),
      .s1_is_req_o(s1_is_req),
      .sweep_en_o(sweep_en),
      .sweep_set_o(sweep_set),
      .sweep_addr_o(sweep_addr),
      .win_empty_o(win_empty),
      .tgt_empty_o(tgt_empty)
  );

  // Write data store: a request with data takes an entry at its acceptance, which travels with it
  // in `req.wd`; the RAM is read at S3 for S4 and S5 (doc/bank.rst, "Write data store"). A
  // request that committed at S3 with data frees its entry when it leaves S5; a squash or a park
  // keeps it (the window or the wait table still holds the request).
  assign wds_alloc = req_valid_i && req_ready_o && bk_has_data(req_i.op);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wd_stage
    if (!rst_ni) begin
      s4_wd_q <= 1'b0;
      s5_wd_q <= 1'b0;
    end else begin
      s4_wd_q <= commit && bk_has_data(s3_op_q.req.op);
      s5_wd_q <= s4_wd_q;
    end
  end

  axl_bank_wds #(
      .Depth(wds_depth(Cfg))
  ) u_wds (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .alloc_idx_o (wds_idx),
      .alloc_i     (wds_alloc),
      .alloc_data_i(bk_wd(req_i)),
      .rd_i        (s3_valid_q && (s3_op_q.kind == AXL_BK_REQ) && bk_has_data(s3_op_q.req.op)),
      .rd_idx_i    (s3_op_q.req.wd),
      .rd_data_o   (s4_wd),
      .s5_load_i   (s4_wd_q),
      .s5_data_o   (s5_wd),
      .free_i      (s5_wd_q),
      .free_idx_i  (s5_op_q.req.wd),
      .empty_o     (wds_empty)
  );

  // Fill queue: the last beat of a refill pushes its MSHR and response (the beat itself goes
  // into the MSHR's line buffer at the same edge); the head is issued as FILL at S1 and popped by
  // that FILL at S4. As deep as the MSHR file, since each MSHR has at most one refill: it never
  // fills, and beats need no ready.
  assign fq_in.mshr = fill_beat_i.mshr;
  assign fq_in.resp = fill_beat_i.resp;

  axl_fifo #(
      .Width      ($bits(axl_bk_fq_t)),
      .Depth      (NumMshr),
      .FallThrough(1'b0)
  ) u_fillq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .flush_i    (1'b0),
      .in_valid_i (fill_beat_valid_i && fill_beat_i.last),
      .in_ready_o (fq_in_ready),
      .in_data_i  (fq_in),
      .out_valid_o(fq_valid),
      .out_ready_i(fq_pop),
      .out_data_o (fq_head),
      .count_o    (fq_count)
  );

  // =============================================================================================
  // Stage registers. A squash at S3 kills the requests in S2 and at S1 (they are still in the
  // request window and are issued again in order); FILL and TGT are never killed.
  // =============================================================================================
  // A CRIT reads no tag and no data array and changes no state (its S3 decision is empty): it
  // needs only S4 (the MSHR's line buffer) and S5. Issued at S1 while S3 is empty, it enters S4
  // at the issue edge, two cycles early, into the slot no S3 operation takes; the operations in
  // S2 follow it by two stages. It may pass operations issued before it: it updates nothing they
  // read, a FILL of its MSHR waits for it at S1, and responses of different operations need no
  // order here (the front end's reorder buffer and per-ID tracking order them). Timing: the
  // select of the S4 register comes from the CRIT issue (crit_take), which follows the fill beat
  // of the same cycle (axl_mshr, "Critical-beat responses").
  logic crit_s4;  // the CRIT issued at S1 enters S4 at this edge

  assign crit_s4 = crit_take && !s3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage_valid
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_upd_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid && !crit_s4 && !(squash_pipe && s1_is_req);
      s3_valid_q <= s2_valid_q && !(squash_pipe && (s2_op_q.kind == AXL_BK_REQ));
      s4_valid_q <= s4_valid_d || crit_s4;
      s5_valid_q <= s4_valid_q;
      s6_upd_q   <= s5_valid_q && s5_dec_q.upd;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage_data
    s2_op_q  <= s1_op;
    s3_op_q  <= s2_op_q;
    s4_op_q  <= crit_s4 ? s1_op : s3_op_q;
    s4_dec_q <= crit_s4 ? '0 : s3_dec;
    s5_op_q  <= s4_op_q;
    s6_set_q <= set_of(s5_op_q.req.addr);
  end

  // =============================================================================================
  // S1/S2/S3: tags, replacement state, lookups
  // =============================================================================================
  logic        [         SetW-1:0] s1_set;
  logic        [         SetW-1:0] s4_set;
  logic        [    LineAddrW-1:0] s4_line;
  logic                            s4_fill;
  logic                            s4_fill_ok;
  logic                            s4_crit;  // CRIT in S4: reads the MSHR's line buffer
  logic                            tag_we;
  // Ways at record width; bits above the way count are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [axl_pkg::WayW-1:0] tag_way;
  /* verilator lint_on UNUSEDSIGNAL */
  axl_bk_tag_t                     tag_entry;

  // Error injection: a command addressed to this bank arms the data or the tag array.
  axl_inj_t                        inj_bank;
  logic                            inj_done_tag;
  logic                            inj_done_data;

  always_comb begin : p_inj_bank
    inj_bank       = inj_i;
    inj_bank.valid = inj_i.valid && (inj_i.bank == BankW'(BankIdx));
  end
  assign inj_done_o = inj_done_tag || inj_done_data;

  assign s1_set = set_of(s1_op.req.addr);
  assign s4_set = set_of(s4_op_q.req.addr);
  assign s4_line = line_of(s4_op_q.req.addr);
  assign s4_fill = s4_valid_q && (s4_op_q.kind == AXL_BK_FILL);
  assign s4_fill_ok = s4_fill && (s4_op_q.resp == AXL_RESP_OKAY);
  assign s4_crit = s4_valid_q && (s4_op_q.kind == AXL_BK_CRIT);

  axl_bank_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_mode_i  (test_mode_i),
      .rd_en_i      (s1_valid),
      .rd_set_i     (s1_set),
      .rd_blocked_o (tag_blocked),
      .rd_land_set_o(tag_land_set),
      .wr_en_i      (tag_we),
      .wr_way_i     (tag_way[WaySelW-1:0]),
      .wr_set_i     (s4_set),
      .wr_entry_i   (tag_entry),
      .sweep_en_i   (sweep_en),
      .sweep_set_i  (sweep_set),
      .inj_i        (inj_bank),
      .inj_done_o   (inj_done_tag),
      .s3_line_i    (line_of(s3_op_q.req.addr)),
      .s3_ent_o     (t_ent),
      .s3_hit_o     (t_hit),
      .s3_hit_way_o (t_hit_way),
      .s3_hit_any_o (t_hit_any),
      .s3_uncorr_o  (t_uncorr),
      .s3_err_any_o (t_err_any),
      .s3_err_way_o (t_err_way),
      .s3_err_syn_o (t_err_syn)
  );

  axl_repl #(
      .Cfg(Cfg)
  ) u_repl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rd_en_i    (s1_valid),
      .rd_set_i   (s1_set),
      .cand_i     (r_cand),
      .invalid_i  (r_invalid),
      .victim_o   (r_victim),
      .victim_ok_o(r_victim_ok),
      .upd_en_i   (s4_valid_q && s4_dec_q.plru_upd && (!s4_fill || s4_fill_ok)),
      .upd_set_i  (s4_set),
      .upd_way_i  (s4_way[WaySelW-1:0]),
      .sweep_en_i (sweep_en),
      .sweep_set_i(sweep_set)
  );

  // =============================================================================================
  // S3: decision
  // =============================================================================================
  logic [1:0] wb_resv;
  logic [1:0] wmb_resv;
  // Configuration (partition and scratchpad ways, prefetch MSHR reserve, scrubber settings),
  // registered once at the bank's input: the S3 decision and the scrubber start from a flop,
  // not from the register block's wires. A change takes effect one cycle later than the
  // register block drives it. Fields no logic reads are trimmed by synthesis.
  axl_csr_t csr_q;
  // The maintenance range, registered likewise; the engine changes it only while no request with
  // range_match is outstanding, and such a request reaches S3 cycles after the change.
  axl_mnt_range_t mnt_range_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_csr
    if (!rst_ni) begin
      csr_q          <= '0;
      mnt_range_s3_q <= '0;
    end else begin
      csr_q          <= csr_i;
      mnt_range_s3_q <= mnt_range_i;
    end
  end
  logic [2:0] hz_valid;
  logic [2:0][SetW-1:0] hz_set;
  logic [2:0] hz_amo;
  logic s5_wb_push;
  logic s4_fill_push;  // failed FILL in S4 with pending write bytes
  logic s5_amo;  // atomic hit in S5
  logic s5_amo_poison;  // the atomic's operand word is uncorrectable
  logic s6_amo;  // atomic result word written into the merge buffer at S6
  logic s5_fix;  // line read with an error to rewrite through the merge buffer at S5
  logic s5_fix_wr;  // that write happens
  logic [WaySelW-1:0] s6_way;  // way of the S6 atomic
  logic [LineAddrW-1:0] s6_line;  // its line
  logic [LineWordW-1:0] s6_widx;  // its word
  logic [63:0] s6_word;  // the new word
  logic amo_err_hit;  // the S3 atomic's refill failed
  axl_resp_e amo_err_resp;  // response of that refill

  assign wb_resv[0]  = s4_valid_q && (s4_dec_q.wb_push || s4_fill_push);
  assign wb_resv[1]  = s5_wb_push;
  assign wmb_resv[0] = s4_valid_q && (s4_dec_q.wmb_wr || s4_dec_q.amo);
  assign wmb_resv[1] = s5_valid_q && (s5_dec_q.wmb_wr || s5_dec_q.amo);
  assign hz_valid    = {s6_upd_q, s5_valid_q && s5_dec_q.upd, s4_valid_q && s4_dec_q.upd};
  assign hz_set      = {s6_set_q, set_of(s5_op_q.req.addr), s4_set};
  // Atomic hits in S5 and S6 on the line of S3 (the S4 entry is never exempt).
  assign hz_amo[0]   = 1'b0;
  assign hz_amo[1]   = s5_amo && (line_of(s5_op_q.req.addr) == line_of(s3_op_q.req.addr));
  assign hz_amo[2]   = s6_amo && (s6_line == line_of(s3_op_q.req.addr));

  // A failed FILL in S4 pushes the pending write bytes of its MSHR at S5.
  always_comb begin : p_fill_push
    s4_fill_push = s4_fill && !s4_fill_ok && (m_inst_pmask != '0);
  end

  // Exclusive reservations: read and written at the S3 decision (architecture, "Exclusive
  // accesses"); no write observation leaves the bank.
  logic excl_pass;

  axl_bank_excl #(
      .Cfg(Cfg)
  ) u_excl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .s3_req_i   (s3_valid_q && (s3_op_q.kind == AXL_BK_REQ)),
      .s3_op_i    (s3_op_q.req.op),
      .s3_src_i   (s3_op_q.req.src),
      .s3_excl_i  (s3_op_q.req.excl),
      .s3_slot_i  (s3_op_q.req.excl_slot),
      .s3_line_i  (line_of(s3_op_q.req.addr)),
      .s3_spm_ok_i((32'(s3_op_q.req.way) < Cfg.NumWays) && csr_q.spm_ways[s3_op_q.req.way]),
      .pass_o     (excl_pass),
      .commit_i   (commit)
  );

  // A write merging into the MSHR of the FILL in S3; a SYNC pending or in S4, S5.
  logic s4_mrg_fill;
  logic sync_busy;
  logic amo_busy;  // no atomic miss entry is left, counting an allocation in S4
  assign s4_mrg_fill = s4_valid_q && (s4_op_q.kind == AXL_BK_REQ) &&
                       (s4_dec_q.act == AXL_ACT_MERGE_WR) && (s4_dec_q.mshr == s3_op_q.mshr);
  assign sync_busy = wb_sync_busy || (s4_valid_q && (s4_dec_q.act == AXL_ACT_SYNC)) ||
                     (s5_valid_q && (s5_dec_q.act == AXL_ACT_SYNC));

  axl_bank_ctl #(
      .Cfg(Cfg)
  ) u_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s3_valid_i    (s3_valid_q),
      .s3_op_i       (s3_op_q),
      .ent_i         (t_ent),
      .hit_i         (t_hit),
      .hit_way_i     (t_hit_way),
      .hit_any_i     (t_hit_any),
      .mshr_hit_i    (m_lk_hit),
      .mshr_resv_i   (m_lk_resv),
      .mshr_idx_o    (m_st_idx),
      .mshr_full_i   (m_st_full),
      .mshr_has_rd_i (m_st_has_rd),
      .mshr_pf_i     (m_st_pf),
      .mshr_free_i   (m_free),
      .fill_pend_i   (m_fill_pend),
      .s4_mrg_wr_i   (s4_mrg_fill),
      .wb_match_i    (wb_lk_match),
      .wb_free_i     (wb_free),
      .wb_busy_i     (wb_lk_busy),
      .sync_busy_i   (sync_busy),
      .cand_o        (r_cand),
      .invalid_o     (r_invalid),
      .victim_i      (r_victim),
      .victim_ok_i   (r_victim_ok),
      .s4_alloc_i    (s4_valid_q && (s4_dec_q.act == AXL_ACT_ALLOC)),
      .wb_resv_i     (wb_resv),
      .wmb_resv_i    (wmb_resv),
      .s4_amo_i      (s4_valid_q && (s4_dec_q.act == AXL_ACT_AMO)),
      .wmb_count_i   (wmb_count),
      .hz_valid_i    (hz_valid),
      .hz_set_i      (hz_set),
      .hz_amo_i      (hz_amo),
      .amo_err_i     (amo_err_hit),
      .amo_err_resp_i(amo_err_resp),
      .amo_busy_i    (amo_busy),
      .behind_i      (wt_behind),
      .excl_pass_i   (excl_pass),
      .terr_any_i    (t_err_any),
      .terr_way_i    (t_err_way),
      .terr_uncorr_i (t_uncorr),
      .csr_i         (csr_q),
      .mnt_range_i   (mnt_range_s3_q),
      .squash_o      (squash),
      .wait_o        (squash_wait),
      .commit_o      (commit),
      .keep_o        (keep),
      .wake_o        (wake),
      .scrub_done_o  (sc_done),
      .fill_drop_o   (fill_drop),
      .dec_o         (s3_dec)
  );

  // Wait table. A request that must wait is parked and leaves the window; younger requests in S2
  // and S1 go on. With the table full a window request squashes and holds the window; a replay
  // that must wait again is parked in its own entry.
  assign s3_replay   = s3_valid_q && (s3_op_q.kind == AXL_BK_REQ) && s3_op_q.replay;
  assign park        = squash_wait && (s3_replay || wt_room);
  assign hold        = squash_wait && !park;
  assign squash_pipe = squash && !park;
  assign win_commit  = (commit || park) && !s3_replay;

  axl_bank_wait #(
      .Cfg(Cfg)
  ) u_wait (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_mode_i(test_mode_i),
      .s3_line_i(line_of(s3_op_q.req.addr)),
      .s3_setlike_i(s3_op_q.req.setway || (s3_op_q.req.op == AXL_OP_SPM_READ) ||
                      (s3_op_q.req.op == AXL_OP_SPM_WRITE)),
      .behind_o(wt_behind),
      .room_o(wt_room),
      .park_i(park && !s3_replay),
      .park_again_i(park && s3_replay),
      .park_idx_i(s3_op_q.wt),
      .park_req_i(s3_op_q.req),
      .park_wake_i(wake),
      .park_amo_own_i(keep),
      .done_i(commit && s3_replay),
      .retry_i(squash_pipe && s3_replay),
      .s3_idx_i(s3_op_q.wt),
      .kill_s2_i(squash_pipe && s2_valid_q && (s2_op_q.kind == AXL_BK_REQ) && s2_op_q.replay),
      .s2_idx_i(s2_op_q.wt),
      .kill_s1_i(squash_pipe && rp_take),
      .rp_valid_o(rp_valid),
      .rp_idx_o(rp_idx),
      .rp_req_o(rp_req),
      .rp_resp_o(rp_resp),
      .rp_take_i(rp_take),
      .fill_i(s4_fill),
      .fill_line_i(m_inst_line),
      .fill_resp_i(s4_op_q.resp),
      .wb_free_i(wb_free_evt),
      .wmb_free_i(wmb_free_evt),
      .amo_free_i(!amo_busy),
      .empty_o(wt_empty),
      .free_evt_o(wt_free_evt)
  );

  // =============================================================================================
  // S4: data access, tag write, MSHR updates
  // =============================================================================================
  logic                       s4_req;
  logic        [LineBits-1:0] s4_fill_line;  // the MSHR's line: refill beats and merged writes
  axl_bk_tgt_t                s4_tgt;
  axl_bk_dec_t                s4_dec_out;

  assign s4_req       = s4_valid_q && (s4_op_q.kind == AXL_BK_REQ);
  assign s4_way       = s4_fill ? m_inst_way : s4_dec_q.way;
  // The line buffer holds the merged line: a beat never overwrites a byte of a merged write.
  assign s4_fill_line = m_inst_pdata;
  // Words that arrived poisoned stay poisoned, whatever bytes the merged writes cover, unless a
  // full-line write was merged (the MSHR clears them then): the rule of the hit path.
  logic [WordsPerLine-1:0] s4_fill_poison;
  assign s4_fill_poison = s4_op_q.self_fill ? '0 : m_inst_poison;
  assign fq_pop = s4_fill && !s4_op_q.self_fill;

  always_comb begin : p_s4_tgt
    s4_tgt       = '0;
    s4_tgt.is_pf = (s4_op_q.req.op == AXL_OP_PREFETCH);
    s4_tgt.src   = s4_op_q.req.src;
    s4_tgt.tag   = s4_op_q.req.tag;
    // An exclusive read merged or allocated at S3 has set its reservation there.
    if (s4_op_q.req.excl && (s4_op_q.req.op == AXL_OP_READ)) s4_tgt.exokay = 1'b1;
  end

  // Tag write of the operation in S4. A FILL's line is the one in its S4 record (read from its
  // MSHR at S1), not the MSHR file's install-line select, which would lengthen the path from the
  // S4 record through the tag encoder into the tag array's write register.
  always_comb begin : p_tag_write
    tag_we    = s4_valid_q && (s4_dec_q.tag_we || s4_dec_q.fix_we);
    tag_way   = s4_dec_q.tag_we ? s4_dec_q.way : s4_dec_q.fix_way;
    tag_entry = s4_dec_q.tag_wr;
    if (s4_fill) begin
      tag_we               = s4_fill_ok;
      tag_way              = m_inst_way;
      tag_entry.valid      = 1'b1;
      tag_entry.dirty      = |m_inst_pmask;
      tag_entry.prefetched = m_inst_pf;
      tag_entry.part       = m_inst_part;
      tag_entry.line       = s4_line;
    end
  end

  // A FILL or CRIT in S3 reads its MSHR's line buffer (RAM) for S4.
  logic m_rd_s3;
  assign m_rd_s3 = s3_valid_q && ((s3_op_q.kind == AXL_BK_FILL) || (s3_op_q.kind == AXL_BK_CRIT));

  axl_mshr #(
      .Cfg    (Cfg),
      .BankIdx(BankIdx)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .lk_line_i        (line_of(s2_op_q.req.addr)),
      .lk_hit_o         (m_lk_hit),
      .lk_resv_o        (m_lk_resv),
      .st_idx_i         (m_st_idx),
      .st_tgt_full_o    (m_st_full),
      .st_has_read_o    (m_st_has_rd),
      .st_pf_o          (m_st_pf),
      .pend_idx_i       (s3_op_q.mshr),
      .pend_o           (m_fill_pend),
      .pend_way_o       (m_fill_way),
      .free_cnt_o       (m_free),
      .alloc_i          (s4_req && (s4_dec_q.act == AXL_ACT_ALLOC)),
      .alloc_line_i     (s4_line),
      .alloc_way_i      (s4_dec_q.way),
      .alloc_crit_i     (s4_op_q.req.addr[OffW-1:0]),
      .alloc_need_i     ((s4_op_q.req.need_words == '0) ? '1 : s4_op_q.req.need_words),
      .alloc_part_i     ((32'(s4_op_q.req.part) < Cfg.NumParts) ? s4_op_q.req.part : '0),
      .alloc_qos_i      (s4_op_q.req.qos),
      .alloc_prot_i     (s4_op_q.req.prot),
      .alloc_pf_i       (s4_dec_q.is_pf),
      .alloc_refill_i   (s4_dec_q.need_refill),
      .alloc_wb_wait_i  (s4_dec_q.wb_match & wb_pend & ~wb_handover),
      .alloc_tgt_valid_i((s4_op_q.req.op == AXL_OP_READ) || (s4_op_q.req.op == AXL_OP_PREFETCH)),
      .alloc_tgt_i      (s4_tgt),
      .alloc_wdata_i    (s4_wd.wdata),
      .alloc_wstrb_i    ((s4_op_q.req.op == AXL_OP_WRITE) ? s4_wd.wstrb : '0),
      .alloc_full_i     ((s4_op_q.req.op == AXL_OP_WRITE) && s4_op_q.req.full_line),
      .mrg_rd_i         (s4_req && (s4_dec_q.act == AXL_ACT_MERGE_RD)),
      .mrg_wr_i         (s4_req && (s4_dec_q.act == AXL_ACT_MERGE_WR)),
      .mrg_idx_i        (s4_dec_q.mshr),
      .mrg_tgt_i        (s4_tgt),
      .mrg_wdata_i      (s4_wd.wdata),
      .mrg_wstrb_i      (s4_wd.wstrb),
      .mrg_full_i       (s4_op_q.req.full_line),
      .s1_idx_i         (s1_mshr),
      .s1_line_o        (s1_mshr_line),
      .inst_req_valid_o (m_si_valid),
      .inst_req_idx_o   (m_si_idx),
      .inst_req_take_i  (si_take),
      .inst_idx_i       (s4_op_q.mshr),
      .inst_release_i   (s4_fill),
      .rd_s3_i          (m_rd_s3),
      .rd_s3_idx_i      (s3_op_q.mshr),
      .inst_line_o      (m_inst_line),
      .inst_way_o       (m_inst_way),
      .inst_part_o      (m_inst_part),
      .inst_pf_o        (m_inst_pf),
      .inst_pdata_o     (m_inst_pdata),
      .inst_pmask_o     (m_inst_pmask),
      .inst_poison_o    (m_inst_poison),
      .inst_need_o      (m_inst_need),
      .inst_rresp_o     (m_inst_rresp),
      .inst_crit_o      (m_inst_crit),
      .inst_tgt_o       (m_inst_tgt),
      .inst_tgt_cnt_o   (m_inst_cnt),
      .wb_handover_i    (wb_handover),
      .beat_valid_i     (fill_beat_valid_i),
      .beat_i           (fill_beat_i),
      .crit_valid_o     (m_crit_valid),
      .crit_idx_o       (m_crit_idx),
      .crit_take_i      (crit_take),
      .crit_pend_o      (m_crit_pend),
      .refill_valid_o   (refill_valid_o),
      .refill_ready_i   (refill_ready_i),
      .refill_o         (refill_o),
      .valid_o          (m_valid),
      .sent_o           (m_sent)
  );

  // Decision as seen by S5: a FILL answers its primary target (if any, and unless a CRIT has
  // answered it) and pushes its pending writes to memory when the refill failed. A CRIT (no
  // decision at S3) answers the primary read with the response of the beats arrived so far.
  always_comb begin : p_s4_dec_out
    s4_dec_out = s4_dec_q;
    if (s4_fill) begin
      s4_dec_out.way      = m_inst_way;
      s4_dec_out.rsp      = (m_inst_cnt != '0) && !m_inst_crit;
      s4_dec_out.rsp_resp = s4_op_q.resp;
      s4_dec_out.wb_push  = !s4_fill_ok && (m_inst_pmask != '0);
    end else if (s4_crit) begin
      s4_dec_out          = '0;
      s4_dec_out.act      = AXL_ACT_CRIT;
      s4_dec_out.rsp      = 1'b1;
      s4_dec_out.rsp_resp = m_inst_rresp;
    end
  end

  // S4 -> S5 registers of a FILL or CRIT (in u_s5): poisoned words of the installed line, or of
  // the needed words for a CRIT, whose other words may not have arrived.
  logic [WordsPerLine-1:0] s4_out_poison;
  logic [WordsPerLine-1:0] s5_fpoison_q;
  assign s4_out_poison = s4_crit ? (m_inst_poison & m_inst_need) : s4_fill_ok ? s4_fill_poison : '0;

  always_ff @(posedge clk_i) begin : p_s5_dec
    s5_dec_q <= s4_dec_out;
  end

  // =============================================================================================
  // S4/S5: data array and merge buffer
  // =============================================================================================
  logic [        SetW-1:0] s5_set;
  logic [   LineAddrW-1:0] s5_line;
  logic                    s5_req;
  logic [    LineBits-1:0] s5_merged;
  logic [WordsPerLine-1:0] s5_merged_poison;
  logic                    s5_rd_err;  // the array read of S5 reports an error

  assign s5_set = set_of(s5_op_q.req.addr);
  assign s5_line = line_of(s5_op_q.req.addr);
  assign s5_req = s5_valid_q && (s5_op_q.kind == AXL_BK_REQ);
  assign s5_rd_err = s5_valid_q && s5_dec_q.data_rd && !d_fwd && d_err;
  assign s5_amo = s5_req && (s5_dec_q.act == AXL_ACT_AMO);

  // Merge-buffer ports. Lookup and drop at the S5 address; one write per cycle: a line at S5 (the
  // merge of a write, the line of an atomic hit, a corrected line), else the word of the S6
  // atomic result. S3 never lets a write merge or an atomic at S5 meet an atomic at S6; a
  // corrected line yields to the S6 word. The atomic's line at S5 carries no write bytes: the
  // merge is of the write's strobes only for WR_HIT (axl_bank_s5).
  logic                    s5_wmb_wr;
  logic                    s5_amo_wr;  // the line of an atomic hit at S5
  logic                    s5_wmb_drop;
  logic                    wmb_wr;
  logic                    wmb_word;
  logic [SetW+WaySelW-1:0] wmb_addr;
  logic [    LineBits-1:0] wmb_data;
  logic [WordsPerLine-1:0] wmb_poison;

  assign s5_wmb_wr   = s5_req && (s5_dec_q.act == AXL_ACT_WR_HIT);
  assign s5_amo_wr   = s5_amo && !s5_amo_poison;

  assign s5_wmb_drop = s5_req && s5_dec_q.wmb_drop;

  always_comb begin : p_wmb_port
    wmb_wr     = s5_wmb_wr || s5_amo_wr || s5_fix_wr || s6_amo;
    wmb_word   = !(s5_wmb_wr || s5_amo_wr || s5_fix_wr);
    wmb_addr   = {s5_set, s5_dec_q.way[WaySelW-1:0]};
    wmb_data   = s5_merged;
    wmb_poison = s5_wmb_wr ? s5_merged_poison : d_base_poison;
    if (wmb_word) begin
      wmb_addr = {s6_set_q, s6_way};
      wmb_data = {WordsPerLine{s6_word}};
    end
  end

  // Data-array port of the operation entering S4, decided at S3 and registered in u_data: the
  // same conditions as s4_valid_q/s4_dec_q.data_rd and s4_fill_ok one cycle later. A FILL's way
  // is that of its MSHR, read at S3.
  assign s4_valid_d = s3_valid_q && (!squash || keep) && !fill_drop;
  assign nx_rd = s4_valid_d && s3_dec.data_rd;
  assign nx_fill = s4_valid_d && (s3_op_q.kind == AXL_BK_FILL) && (s3_op_q.resp == AXL_RESP_OKAY);
  assign nx_addr = {
    set_of(s3_op_q.req.addr),
    (s3_op_q.kind == AXL_BK_FILL) ? m_fill_way[WaySelW-1:0] : s3_dec.way[WaySelW-1:0]
  };

  axl_bank_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .nx_rd_i       (nx_rd),
      .nx_fill_i     (nx_fill),
      .nx_addr_i     (nx_addr),
      .fill_line_i   (s4_fill_line),
      .fill_poison_i (s4_fill_poison),
      .sweep_en_i    (sweep_en),
      .sweep_addr_i  (sweep_addr),
      .drain_o       (d_drain),
      .s4_inval_i    (s4_valid_q && s4_dec_q.tag_we && !s4_dec_q.tag_wr.valid),
      .s4_addr_i     ({s4_set, s4_dec_q.way[WaySelW-1:0]}),
      .s5_wmb_upd_i  (s5_req && (s5_wmb_wr || (s5_dec_q.act == AXL_ACT_AMO) || s5_dec_q.wmb_drop)),
      .s6_wmb_wr_i   (s6_amo),
      .s6_addr_i     ({s6_set_q, s6_way}),
      .inj_i         (inj_bank),
      .inj_done_o    (inj_done_data),
      .s5_addr_i     ({s5_set, s5_dec_q.way[WaySelW-1:0]}),
      .base_o        (d_base),
      .base_poison_o (d_base_poison),
      .fwd_o         (d_fwd),
      .arr_uncorr_o  (d_uncorr),
      .arr_uncorr_w_o(d_uncorr_w),
      .arr_err_o     (d_err),
      .arr_fix_o     (d_fix),
      .arr_syn_o     (d_syn),
      .arr_word_o    (d_word),
      .wmb_wr_i      (wmb_wr),
      .wmb_word_i    (wmb_word),
      .wmb_widx_i    (s6_widx),
      .wmb_addr_i    (wmb_addr),
      .wmb_data_i    (wmb_data),
      .wmb_poison_i  (wmb_poison),
      .wmb_drop_i    (s5_wmb_drop),
      .wmb_count_o   (wmb_count),
      .wmb_free_evt_o(wmb_free_evt)
  );

  // =============================================================================================
  // S6: atomic unit; atomic result word into the merge buffer
  // =============================================================================================
  // A line read at S4 with a corrected single-bit error, or with an uncorrectable word not yet
  // stored with the poison mark, that stays in the array is written back through the merge buffer
  // at S5 (in-place correction; its uncorrectable words are written poisoned), unless an atomic
  // result takes the port at S6 or the merge buffer has no entry left beyond the one reserved by
  // S4 and one for the write S3 may admit in this cycle.
  logic                     s6_cmp_eq;
  logic                     s5_fix_room;
  // Way at record width; bits above the way count are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [axl_pkg::WayW-1:0] s6_way_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     s4_amo_alloc;
  logic                     amo_pend;

  assign s5_fix = s5_valid_q && s5_dec_q.data_rd && !d_fwd && d_fix &&
                  ((s5_dec_q.act == AXL_ACT_RD_HIT) || (s5_dec_q.act == AXL_ACT_TGT) ||
                   (s5_dec_q.act == AXL_ACT_SCRUB) ||
                   ((s5_dec_q.act == AXL_ACT_MAINT) && !s5_dec_q.wmb_drop));
  assign s4_amo_alloc = s4_req && (s4_dec_q.act == AXL_ACT_ALLOC) &&
                        (s4_op_q.req.op == AXL_OP_ATOMIC);

  axl_amo #(
      .Cfg(Cfg)
  ) u_amo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .s5_amo_i      (s5_amo),
      .s5_poison_i   (s5_amo_poison),
      .s5_line_i     (d_base),
      .s5_way_i      (s5_dec_q.way),
      .s5_line_addr_i(s5_line),
      .s5_off_i      (s5_op_q.req.addr[OffW-1:0]),
      .s5_wdata_i    (s5_wd.wdata),
      .s5_cmp_i      (s5_wd.amo_cmp),
      .s5_op_i       (s5_op_q.req.amo_op),
      .s5_size_i     (s5_op_q.req.amo_size),
      .s5_be_i       (s5_op_q.req.amo_be),
      .s6_amo_o      (s6_amo),
      .s6_way_o      (s6_way_rec),
      .s6_line_addr_o(s6_line),
      .s6_widx_o     (s6_widx),
      .s6_word_o     (s6_word),
      .s6_cmp_eq_o   (s6_cmp_eq),
      .alloc_i       (s4_amo_alloc),
      .alloc_line_i  (s4_line),
      .fill_i        (s4_fill),
      .fill_line_i   (m_inst_line),
      .fill_resp_i   (s4_op_q.resp),
      .s3_line_i     (line_of(s3_op_q.req.addr)),
      .clear_i       (commit && amo_err_hit && (s3_op_q.req.op == AXL_OP_ATOMIC)),
      .err_hit_o     (amo_err_hit),
      .err_resp_o    (amo_err_resp),
      .pend_o        (amo_pend),
      .busy_o        (amo_busy)
  );

  assign s6_way = s6_way_rec[WaySelW-1:0];
  // Room beyond the entry reserved by a line write in S4 and one for a write that S3 admits in
  // this cycle (its check does not see this opportunistic write).
  assign s5_fix_room = (WmbDepth - 32'(wmb_count)) > (32'(wmb_resv[0]) + 1);
  assign s5_fix_wr = s5_fix && !s6_amo && s5_fix_room;

  // Patrol scrubber: steps enter at S1 at the lowest priority.
  logic sc_drop;
  assign sc_drop = s3_valid_q && (s3_op_q.kind == AXL_BK_SCRUB) && !sc_done;

  axl_scrub #(
      .Cfg(Cfg)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (csr_q.scrub_enable && !sweep_en),
      .interval_i   (csr_q.scrub_interval),
      .step_valid_o (sc_valid),
      .step_set_o   (sc_set),
      .step_way_o   (sc_way),
      .step_urgent_o(sc_urgent),
      .step_take_i  (sc_take),
      .step_done_i  (sc_done),
      .step_drop_i  (sc_drop)
  );

  // =============================================================================================
  // S5: responses, write-back pushes
  // =============================================================================================
  logic [WordsPerLine-1:0] wb_push_poison;

  axl_bank_s5 u_s5 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (test_mode_i),
      .s4_load_i       (s4_fill || s4_crit),
      .s4_line_i       (m_inst_pdata),
      .s4_mask_i       (m_inst_pmask),
      .s4_tgt_i        (m_inst_tgt[0]),
      .s4_poison_i     (s4_out_poison),
      .s5_valid_i      (s5_valid_q),
      .s5_op_i         (s5_op_q),
      .s5_dec_i        (s5_dec_q),
      .s5_wd_i         (s5_wd),
      .base_i          (d_base),
      .base_poison_i   (d_base_poison),
      .fpoison_o       (s5_fpoison_q),
      .merged_o        (s5_merged),
      .merged_poison_o (s5_merged_poison),
      .amo_poison_o    (s5_amo_poison),
      .rsp_push_o      (rspq_push),
      .rsp_o           (rspq_data),
      .wb_push_data_o  (wb_push_data),
      .wb_push_poison_o(wb_push_poison)
  );

  assign s5_wb_push = s5_valid_q && s5_dec_q.wb_push;
  assign wb_push    = s5_wb_push;

  axl_wbuf #(
      .Cfg    (Cfg),
      .BankIdx(BankIdx)
  ) u_wbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .push_i        (wb_push),
      .push_data_i   (wb_push_data),
      .push_poison_i (wb_push_poison),
      .free_cnt_o    (wb_free),
      .lk_line_i     (line_of(s2_op_q.req.addr)),
      .lk_match_o    (wb_lk_match),
      .pend_o        (wb_pend),
      .handover_o    (wb_handover),
      .lk_busy_o     (wb_lk_busy),
      .sync_i        (s5_req && (s5_dec_q.act == AXL_ACT_SYNC)),
      .sync_tag_i    (s5_op_q.req.tag),
      .sync_busy_o   (wb_sync_busy),
      .mrsp_valid_o  (wb_mrsp_valid),
      .mrsp_o        (wb_mrsp),
      .mrsp_take_i   (wb_mrsp_take),
      .wb_valid_o    (wb_valid_o),
      .wb_ready_i    (wb_ready_i),
      .wb_o          (wb_o),
      .wb_ack_valid_i(wb_ack_valid_i),
      .wb_ack_i      (wb_ack_i),
      .empty_o       (wb_empty),
      .free_evt_o    (wb_free_evt),
      .err_valid_o   (wb_err_valid),
      .err_o         (wb_err)
  );

  // Response queue: the head and the next entry in registers, the other entries in a two-port
  // RAM (on the platform's macros on ASAP7), behaving as axl_fifo without fall-through.
  axl_fifo_ram #(
      .Width($bits(axl_rsp_t)),
      .Depth(RspDepth)
  ) u_rspq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .flush_i    (1'b0),
      .in_valid_i (rspq_push),
      .in_ready_o (rspq_ready),
      .in_data_i  (rspq_data),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .count_o    (rspq_count)
  );

  // =============================================================================================
  // Error records and prefetch events (registered outputs)
  // =============================================================================================
  logic pmu_ecc_corr;
  logic pmu_ecc_uncorr;
  logic err_drop;
  logic err_held;

  axl_bank_evt #(
      .Cfg    (Cfg),
      .BankIdx(BankIdx)
  ) u_evt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s3_terr_i       ((commit || sc_done) && t_err_any),
      .s3_terr_uncorr_i(|t_uncorr),
      .s3_terr_way_i   (t_err_way),
      .s3_terr_syn_i   (t_err_syn),
      .s4_scrub_i      (s4_op_q.kind == AXL_BK_SCRUB),
      .s4_set_i        (s4_set),
      .s4_req_i        (s4_req),
      .s4_op_i         (s4_op_q.req.op),
      .s4_line_i       (s4_line),
      .s4_part_i       (s4_op_q.req.part),
      .s4_pf_hint_i    (s4_op_q.req.pf_hint),
      .s4_act_i        (s4_dec_q.act),
      .s4_mshr_pf_i    (s4_dec_q.mshr_pf),
      .s4_pf_hit_i     (s4_dec_q.pf_hit),
      .s5_valid_i      (s5_valid_q),
      .s5_req_i        (s5_req),
      .s5_dec_i        (s5_dec_q),
      .s5_line_i       (s5_line),
      .s5_fpoison_i    (s5_fpoison_q),
      .rd_err_i        (s5_rd_err),
      .rd_uncorr_i     (d_uncorr),
      .rd_syn_i        (d_syn),
      .rd_word_i       (d_word),
      .line_poison_i   (d_base_poison),
      .wb_err_valid_i  (wb_err_valid),
      .wb_err_i        (wb_err),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .pf_evt_valid_o  (pf_evt_valid_o),
      .pf_evt_o        (pf_evt_o),
      .ecc_corr_o      (pmu_ecc_corr),
      .ecc_uncorr_o    (pmu_ecc_uncorr),
      .drop_o          (err_drop),
      .held_o          (err_held)
  );

  axl_bank_pmu u_pmu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s3_park_i     (park && !s3_replay),
      .s3_replay_i   (s3_replay || (squash_pipe && (s3_op_q.kind == AXL_BK_REQ))),
      .s3_src_i      (s3_op_q.req.src),
      .s3_part_i     ((32'(s3_op_q.req.part) < Cfg.NumParts) ? s3_op_q.req.part : '0),
      .s4_req_i      (s4_req),
      .s4_act_i      (s4_dec_q.act),
      .s4_op_i       (s4_op_q.req.op),
      .s4_src_i      (s4_op_q.req.src),
      .s4_part_i     ((32'(s4_op_q.req.part) < Cfg.NumParts) ? s4_op_q.req.part : '0),
      .s4_pf_hit_i   (s4_dec_q.pf_hit),
      .s4_mshr_pf_i  (s4_dec_q.mshr_pf),
      .s4_occ_dec_i  (s4_dec_q.occ_dec),
      .s4_occ_part_i (s4_dec_q.occ_part),
      .s4_install_i  (s4_fill_ok),
      .s4_inst_part_i(m_inst_part),
      .wb_send_i     (wb_valid_o && wb_ready_i),
      .mshr_full_i   (m_free == '0),
      .ecc_corr_i    (pmu_ecc_corr),
      .ecc_uncorr_i  (pmu_ecc_uncorr),
      .pmu_evt_o     (pmu_evt_o)
  );

  // =============================================================================================
  // Status
  // =============================================================================================
  always_comb begin : p_mshr_free
    mshr_free_o = '0;
    mshr_free_o[MshrCntW-1:0] = m_free;
  end
  assign idle_o = !sweep_en && win_empty && wt_empty && tgt_empty && !s2_valid_q && !s3_valid_q &&
                  !s4_valid_q && !s5_valid_q && (m_valid == '0) && wb_empty &&
                  (wmb_count == '0) && (fq_count == '0) && (rspq_count == '0) && !refill_valid_o &&
                  !s6_amo;

  // =============================================================================================
  // Observation points for a passive coverage monitor
  // =============================================================================================
  // Read by a bound monitor and by the cover properties of the assertion section.
  logic obs_rd_hit;
  logic obs_wr_hit;
  logic obs_miss;
  logic obs_merge;
  logic obs_evict;
  logic obs_wb_around;
  logic obs_fill;
  logic obs_fill_err;
  logic obs_replay;
  logic obs_replay_wait;
  logic obs_wmb_fwd;
  logic obs_wmb_drain;
  logic obs_wb_wait;
  logic obs_wb_send;
  logic obs_amo;
  logic obs_amo_fwd;
  logic obs_amo_miss;
  logic obs_amo_cmp_eq;
  logic obs_spm;
  logic obs_spm_decerr;
  logic obs_maint;
  logic obs_maint_wb;
  logic obs_scrub;
  logic obs_tag_fix;
  logic obs_data_fix;
  logic obs_err_drop;
  logic obs_wr_valid;
  logic obs_park;
  logic obs_park_behind;
  logic obs_park_again;
  logic obs_hold;
  logic obs_sync;
  logic obs_excl_fail;
  logic [LineAddrW-1:0] obs_wr_line;
  logic obs_scrub_urgent;
  logic obs_scrub_drop;

  assign obs_rd_hit = commit && (s3_dec.act == AXL_ACT_RD_HIT);
  assign obs_wr_hit = commit && (s3_dec.act == AXL_ACT_WR_HIT);
  assign obs_miss = s4_req && (s4_dec_q.act == AXL_ACT_ALLOC);
  assign obs_merge       = s4_req && ((s4_dec_q.act == AXL_ACT_MERGE_RD) ||
                                      (s4_dec_q.act == AXL_ACT_MERGE_WR));
  assign obs_evict = s5_req && (s5_dec_q.act == AXL_ACT_ALLOC) && s5_dec_q.victim_wb;
  assign obs_wb_around = s5_req && (s5_dec_q.act == AXL_ACT_WR_AROUND);
  assign obs_fill = s4_fill;
  assign obs_fill_err = s4_fill && !s4_fill_ok;
  assign obs_replay = squash;
  assign obs_replay_wait = squash_wait;
  assign obs_wmb_fwd = s5_valid_q && s5_dec_q.data_rd && d_fwd;
  assign obs_wmb_drain = d_drain;
  assign obs_wb_wait = obs_miss && ((s4_dec_q.wb_match & wb_pend & ~wb_handover) != '0);
  assign obs_wb_send = wb_valid_o && wb_ready_i;
  assign obs_amo = commit && (s3_dec.act == AXL_ACT_AMO);
  assign obs_amo_fwd = obs_amo && (hz_amo[1] || hz_amo[2]);
  assign obs_amo_miss = s4_amo_alloc;
  assign obs_amo_cmp_eq = s6_amo && s6_cmp_eq;
  assign obs_spm = s5_req && (s5_dec_q.act != AXL_ACT_ERR_RSP) &&
                   ((s5_op_q.req.op == AXL_OP_SPM_READ) || (s5_op_q.req.op == AXL_OP_SPM_WRITE));
  assign obs_spm_decerr = s5_req && (s5_dec_q.rsp_resp == AXL_RESP_DECERR);
  assign obs_maint = s5_req && (s5_dec_q.act == AXL_ACT_MAINT);
  assign obs_maint_wb = obs_maint && s5_dec_q.victim_wb;
  assign obs_scrub = sc_done;
  assign obs_tag_fix = s4_valid_q && s4_dec_q.fix_we;
  assign obs_data_fix = s5_fix_wr;
  assign obs_err_drop = err_drop;
  // Every write is ordered at S5 (merge buffer, MSHR pending data or write-back buffer).
  assign obs_wr_valid = s5_req && ((s5_dec_q.act == AXL_ACT_WR_HIT) ||
                                   (s5_dec_q.act == AXL_ACT_MERGE_WR) ||
                                   (s5_dec_q.act == AXL_ACT_WR_AROUND) ||
                                   (s5_amo && !s5_amo_poison) ||
                                   ((s5_dec_q.act == AXL_ACT_ALLOC) &&
                                    (s5_op_q.req.op == AXL_OP_WRITE)));
  assign obs_wr_line = s5_line;
  assign obs_park = park && !s3_replay;
  assign obs_park_behind = obs_park && wt_behind;
  assign obs_park_again = park && s3_replay;
  assign obs_hold = hold;
  assign obs_sync = s5_req && (s5_dec_q.act == AXL_ACT_SYNC);
  assign obs_excl_fail = commit && s3_op_q.req.excl && (s3_op_q.req.op == AXL_OP_WRITE) &&
                         !excl_pass;
  assign obs_scrub_urgent = sc_take && sc_urgent;
  assign obs_scrub_drop = sc_drop;

  // =============================================================================================
  // Assertions
  // =============================================================================================
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_bank, BankIdx < Cfg.NumBanks, "BankIdx below NumBanks")
  `AXL_ELAB_CHECK(gen_chk_win, WinDepth == (1 << WinIdxW), "window index width")
  // The bank's request record is axl_req_t without the stored data, plus the store entry and the
  // full-line flag: a field added to one record and not to the other fails here.
  `AXL_ELAB_CHECK(gen_chk_bk_req, unsigned'($bits(axl_bk_req_t)) == unsigned'($bits(axl_req_t)
                  ) - WdsDataW + WdsIdxW + 1,
                  "axl_bk_req_t must hold every field of axl_req_t but the stored data")
  `AXL_ELAB_CHECK(gen_chk_wd, unsigned'($bits(axl_bk_wd_t)) == WdsDataW, "write data store word")

`ifndef AXL_ASSERT_OFF
  // Responses are never lost: requests accepted minus responses given. A request is answered
  // once, by S5 of its own operation, of its FILL, of its TGT or, for a clean that pushed its
  // line, of its MRSP after the write-back acknowledgement.
  localparam int unsigned MaxOutstanding = WinDepth + wait_depth(
      Cfg
  ) + NumMshr * MaxTgt + RspDepth + cfg_wb_out(
      Cfg
  ) + 8;
  int unsigned outstanding_q;
  logic req_hs;
  logic rsp_hs;
  assign req_hs = req_valid_i && req_ready_o;
  assign rsp_hs = rsp_valid_o && rsp_ready_i;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_outstanding
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + (req_hs ? 1 : 0) - (rsp_hs ? 1 : 0);
    end
  end
  `AXL_ASSERT_NEVER(a_rsp_without_req, rsp_hs && !req_hs && (outstanding_q == 0))

  // A clean that pushed its line is answered only after the memory side acknowledged that
  // write-back (a requester's tags are unique among its outstanding requests): shadow of the
  // write-back entries holding a clean's line, from the push to the acknowledgement.
  localparam int unsigned ChkWbOut = cfg_wb_out(Cfg);  // write-back records
  logic [ChkWbOut-1:0]              chk_clean_q;
  logic [ChkWbOut-1:0][ReqTagW-1:0] chk_clean_tag_q;
  logic                             chk_clean_push;
  logic                             chk_clean_early;
  assign chk_clean_push = wb_push && s5_req && (s5_dec_q.act == AXL_ACT_MAINT);
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_clean
    if (!rst_ni) begin
      chk_clean_q <= '0;
    end else begin
      if (wb_ack_valid_i) chk_clean_q[wb_ack_i.wb[idx_w(ChkWbOut)-1:0]] <= 1'b0;
      if (chk_clean_push) chk_clean_q[u_wbuf.push_idx] <= 1'b1;
    end
  end
  always_ff @(posedge clk_i) begin : p_chk_clean_tag
    if (chk_clean_push) chk_clean_tag_q[u_wbuf.push_idx] <= s5_op_q.req.tag;
  end
  always_comb begin : p_chk_clean_early
    chk_clean_early = chk_clean_push && (rspq_data.tag == s5_op_q.req.tag);
    for (int unsigned e = 0; e < ChkWbOut; e++) begin
      if (chk_clean_q[e] && (chk_clean_tag_q[e] == rspq_data.tag)) chk_clean_early = 1'b1;
    end
  end
  `AXL_ASSERT_NEVER(a_clean_rsp_after_wb,
                    rspq_push && (rspq_data.src == AXL_SRC_MAINT) && chk_clean_early)
  `AXL_ASSERT(a_outstanding_bound, outstanding_q <= MaxOutstanding)

  // Bounded wait of the fill queue head: a FILL needs only room in the response queue and, with
  // an error and pending write bytes, a write-back entry; the bound is generous (FillBound
  // cycles of a stopped requester or memory side would trip it).
  localparam int unsigned FillBound = 100_000;
  int unsigned fq_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_fq_age
    if (!rst_ni) begin
      fq_age_q <= 0;
    end else begin
      fq_age_q <= (fq_valid && !fq_pop) ? fq_age_q + 1 : 0;
    end
  end
  `AXL_ASSERT(a_fill_head_bounded, fq_age_q < FillBound)
  `AXL_ASSERT(a_idle_answered, idle_o |-> (outstanding_q == 0))
  // Every store entry is returned once the bank is idle.
  `AXL_ASSERT(a_idle_wds, idle_o |-> wds_empty)

  // Cover points on the observation points.
  c_rd_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_rd_hit);
  c_wr_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wr_hit);
  c_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_miss);
  c_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_merge);
  c_evict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_evict);
  c_wb_around :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wb_around);
  c_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_fill);
  c_fill_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_fill_err);
  c_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_replay);
  // A CRIT enters S4 at its issue edge; a CRIT goes through S2 and S3 because S3 was busy.
  c_crit_s4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crit_s4);
  c_crit_s2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crit_take && s3_valid_q);
  c_replay_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_replay_wait);
  c_wmb_fwd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wmb_fwd);
  c_wmb_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wmb_drain);
  c_wb_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wb_wait);
  c_wb_send :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wb_send);
  c_amo :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_amo);
  c_amo_fwd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_amo_fwd);
  c_amo_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_amo_miss);
  c_amo_cmp_eq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_amo_cmp_eq);
  c_spm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_spm);
  c_spm_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_spm_decerr);
  c_maint :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_maint);
  c_maint_wb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_maint_wb);
  c_scrub :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_scrub);
  c_tag_fix :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_tag_fix);
  c_data_fix :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_data_fix);
  c_err_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_held);
  c_err_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_err_drop);
  c_park :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_park);
  c_park_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_park_behind);
  c_park_again :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_park_again);
  c_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_hold);
  c_sync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_sync);
  c_excl_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_excl_fail);
  c_wr_ordered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_wr_valid && (obs_wr_line != '0));
  c_scrub_urgent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_scrub_urgent);
  c_scrub_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_scrub_drop);
  c_err_ovf :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o && err_o.ovf);
  c_inj_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inj_done_o);
`endif

  `AXL_ASSERT_NEVER(a_rspq_overflow, rspq_push && !rspq_ready)
  // Containment: a line answered or written back from the array names every word the decode
  // found uncorrectable (a poisoned word never leaves as good data); the error queue is bounded.
`ifndef AXL_ASSERT_OFF
  logic chk_rsp_line;  // the response carries the line read from the array at S4
  assign chk_rsp_line = rspq_push && s5_dec_q.data_rd && !d_fwd &&
                        ((s5_dec_q.act == AXL_ACT_RD_HIT) || (s5_dec_q.act == AXL_ACT_AMO) ||
                         ((s5_dec_q.act == AXL_ACT_TGT) && (s5_dec_q.rsp_resp == AXL_RESP_OKAY)));
`endif
  `AXL_ASSERT_NEVER(a_rsp_poison, chk_rsp_line && ((d_uncorr_w & ~rspq_data.poison) != '0))
  `AXL_ASSERT_NEVER(
      a_wb_poison, wb_push && s5_dec_q.data_rd && !d_fwd && ((d_uncorr_w & ~wb_push_poison) != '0))
  `AXL_ASSERT(a_amo_poison_no_write, s5_amo && s5_amo_poison |=> !s6_amo)
  // A full-line write replaces its line without reading it: a write hit or scratchpad write
  // leaves the data port to others and raises no data error record, and an install after a
  // merged full-line write carries no poison of the refill (so no AXL_ERR_MEM_READ either).
`ifndef AXL_ASSERT_OFF
  logic chk_full_s4;  // S4 holds a full-line write hit (cache or scratchpad)
  logic chk_full_s5;  // S5 holds one
  logic chk_fill_full;  // the FILL in S4 installs an MSHR into which a full-line write merged
  assign chk_full_s4   = s4_req && (s4_dec_q.act == AXL_ACT_WR_HIT) && s4_op_q.req.full_line;
  assign chk_full_s5   = s5_req && (s5_dec_q.act == AXL_ACT_WR_HIT) && s5_op_q.req.full_line;
  assign chk_fill_full = s4_fill && u_mshr.full_q[s4_op_q.mshr[idx_w(NumMshr)-1:0]];
`endif
  `AXL_ASSERT_NEVER(a_full_line_no_read, chk_full_s4 && u_data.rd_q)
  `AXL_ASSERT_NEVER(a_full_line_no_err, chk_full_s5 && (s5_rd_err || u_evt.err_new[0]))
  `AXL_ASSERT_NEVER(a_full_fill_no_poison, chk_fill_full && (s4_out_poison != '0))
  // The merge buffer has one write port: S3 never lets a merge or an atomic at S5 meet an atomic
  // at S6.
  `AXL_ASSERT_NEVER(a_wmb_one_writer, s6_amo && (s5_wmb_wr || s5_amo))
  // An atomic waiting for the install of its miss has an MSHR in flight.
  `AXL_ASSERT(a_amo_pend_mshr, amo_pend |-> (m_valid != '0))
  // An atomic exempt from the hazard of an atomic in S5 or S6 uses the same way.
  `AXL_ASSERT(a_amo_fwd_way, obs_amo_fwd && hz_amo[1] |-> (s3_dec.way == s5_dec_q.way))
  // Refill beats: one per cycle on the one input, only for an MSHR that waits for its refill
  // (checked in axl_mshr), never during the reset sweep; the fill queue never overflows.
  `AXL_ASSERT_NEVER(a_beat_in_sweep, fill_beat_valid_i && sweep_en)
  `AXL_ASSERT(a_beat_allocated, fill_beat_valid_i |-> m_valid[fill_beat_i.mshr[idx_w(NumMshr
                                )-1:0]] && m_sent[fill_beat_i.mshr[idx_w(NumMshr
                                )-1:0]] && (32'(fill_beat_i.mshr) < NumMshr))
  `AXL_ASSERT_NEVER(a_fillq_overflow, fill_beat_valid_i && fill_beat_i.last && !fq_in_ready)
  // CRIT before FILL per MSHR: a FILL reaching S4 finds its CRIT issued (or none owed), and a
  // CRIT in S4 reads an MSHR that is still allocated.
  `AXL_ASSERT_NEVER(a_fill_before_crit, s4_fill && m_crit_pend[s4_op_q.mshr[idx_w(NumMshr)-1:0]])
  `AXL_ASSERT(a_crit_allocated, s4_crit |-> m_valid[s4_op_q.mshr[idx_w(NumMshr)-1:0]])
  // The CRIT's needed words have all arrived when it reads the line buffer.
  `AXL_ASSERT(a_crit_words, s4_crit |-> ((m_inst_need & ~u_mshr.arr_q[s4_op_q.mshr[idx_w(NumMshr
                            )-1:0]]) == '0))
  logic chk_s3_win;  // S3 holds a request of the window
  assign chk_s3_win = s3_valid_q && (s3_op_q.kind == AXL_BK_REQ) && !s3_op_q.replay;
  `AXL_ASSERT(a_s3_oldest, chk_s3_win |-> (s3_op_q.win == u_front.head_q))
  `AXL_ASSERT_NEVER(a_hit_and_mshr,
                    s3_valid_q && (s3_op_q.kind == AXL_BK_REQ) && (|t_hit) && (|m_lk_hit))
  // Operations that write tags (REQ, FILL, SCRUB) read their set word at S1: in a cycle in which
  // the tag array is written only a REQ of the written set is issued (it reads the landed word).
  // The data array's registered port is the S4 operation's access.
`ifndef AXL_ASSERT_OFF
  logic chk_s1_tag_rd;  // the S1 operation needs its tag read
  logic chk_s1_land;  // the S1 operation may read the landed tag word: a request of its set
  logic chk_port_s4;  // the data array's port matches the S4 operation
  assign chk_s1_tag_rd = (s1_op.kind == AXL_BK_REQ) || (s1_op.kind == AXL_BK_FILL) ||
                         (s1_op.kind == AXL_BK_SCRUB);
  assign chk_s1_land = (s1_op.kind == AXL_BK_REQ) && (s1_set == tag_land_set);
  assign chk_port_s4 = (u_data.rd_q == (s4_valid_q && s4_dec_q.data_rd)) &&
                       (u_data.fill_q == s4_fill_ok) &&
                       (!(u_data.rd_q || u_data.fill_q) ||
                        (u_data.addr_q == {s4_set, s4_way[WaySelW-1:0]}));
`endif
  // While a tag write lands, an operation that needs its tag read is a request of the landing
  // set, which takes the landed word (axl_bank_tag).
  `AXL_ASSERT(a_tag_read_blocked, (s1_valid && tag_blocked && chk_s1_tag_rd) |-> chk_s1_land)
  `AXL_ASSERT_NEVER(a_data_port_conflict, s4_valid_q && s4_dec_q.data_rd && s4_fill_ok)
  `AXL_ASSERT(a_data_port_s4, chk_port_s4)
  // The FILL's line in its record is its MSHR's line (the tag write takes the record's).
  `AXL_ASSERT(a_fill_line, s4_fill |-> (s4_line == m_inst_line))
  `AXL_ASSERT(a_fill_queue_head,
              s4_fill && !s4_op_q.self_fill |-> fq_valid && (fq_head.mshr == s4_op_q.mshr))
  `AXL_ASSERT_HANDSHAKE(a_rsp_stable, rsp_valid_o, rsp_ready_i, rsp_o)
  `AXL_ASSERT_HANDSHAKE(a_refill_stable, refill_valid_o, refill_ready_i, refill_o)
  `AXL_ASSERT_HANDSHAKE(a_wb_stable, wb_valid_o, wb_ready_i, wb_o)
  `AXL_ASSUME(a_req_stable, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `AXL_ASSERT_KNOWN(a_known_out, {req_ready_o, rsp_valid_o, refill_valid_o, wb_valid_o,
                                  pf_evt_valid_o, err_valid_o, idle_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
