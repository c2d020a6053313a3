// Front of the bank pipeline: request window, fill target sequencer, reset sweep and the S1
// arbiter.
//
// Request window: every accepted request is stored (WinDepth entries) until it passes S3 without
// a squash or is parked in the wait table (s3_commit_i). S1 issues the entry at the issue
// pointer, or req_i itself in the cycle it is accepted when every stored entry has been issued
// (no added latency). A squash at S3 moves the issue pointer back to the oldest entry, so
// requests pass S3 in arrival order across replays; after a squash for a missing resource with
// the wait table full (s3_wait_i) nothing is issued from the window until res_evt_i. A replay
// of the wait table (rp_*) goes ahead of window requests and is not held by that wait.
// req_ready_o depends on registers only.
// Fill target sequencer: loaded by a FILL at S4 with the MSHR's targets; issues one TGT per cycle
// for the secondary targets (the FILL answers the primary one).
// CRIT: the primary read of an MSHR whose needed words have arrived, answered from the MSHR's
// line buffer; issued before the FILL of that MSHR (the fill queue head waits while its MSHR
// owes a CRIT).
// S1 priority: reset sweep, TGT, CRIT, FILL (fill queue head, else an MSHR without refill), MRSP,
// forced bubble, replay, request, scrub step (ahead of requests when urgent). An atomic is held
// at S1 for one cycle while an atomic is in S2 (set hazard and merge-buffer port of axl_bank_ctl).
// While a tag write lands (tag_blocked_i) no FILL or SCRUB is issued, and a request only if its
// set is the landing set (tag_land_set_i), whose word the tag array forwards.
// The reset sweep runs Sets * Ways cycles after reset, one {set, way} per cycle (tags of the
// set, the data line of {set, way}); nothing is issued meanwhile.
`include "axl_assert.svh"

module axl_bank_front #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg),
    localparam int unsigned WaySelW = axl_pkg::cfg_way_w(Cfg)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // Requests
    input logic req_valid_i,  // request
    output logic req_ready_o,  // window has room
    input axl_bank_pkg::axl_bk_req_t req_i,  // request record (data in the write data store)
    // Fill sources
    input logic fq_valid_i,  // fill queue head
    input logic [axl_pkg::MshrIdxW-1:0] fq_mshr_i,  // its MSHR
    input axl_pkg::axl_resp_e fq_resp_i,  // its response
    input logic fq_crit_pend_i,  // its MSHR still owes a CRIT
    input logic crit_valid_i,  // an MSHR's primary read can be answered
    input logic [axl_pkg::MshrIdxW-1:0] crit_mshr_i,  // that MSHR
    output logic crit_take_o,  // issued now as CRIT
    input logic si_valid_i,  // MSHR without refill
    input logic [axl_pkg::MshrIdxW-1:0] si_idx_i,  // that MSHR
    output logic si_take_o,  // issued now
    output logic [axl_pkg::MshrIdxW-1:0] s1_mshr_o,  // MSHR of a FILL or CRIT at S1
    input logic [axl_pkg::LineAddrW-1:0] s1_mshr_line_i,  // its line
    // Issue conditions
    input logic fill_busy_i,  // a FILL in S2 to S4
    input logic rsp_room_i,  // response queue room
    // Maintenance responses owed by the write-back buffer
    input logic mrsp_valid_i,  // a clean's write-back was acknowledged
    input axl_bank_pkg::axl_bk_mrsp_t mrsp_i,  // its tag and operation
    output logic mrsp_take_o,  // issued now as MRSP
    input logic force_bubble_i,  // merge buffer nearly full
    input logic tag_blocked_i,  // tag RAM port busy writing: no FILL or SCRUB
    input logic [SetW-1:0] tag_land_set_i,  // set written: a REQ of it may issue (forwarded)
    input logic s2_amo_i,  // S2 holds an atomic request
    // Replays from the wait table
    input logic rp_valid_i,  // a parked request is eligible
    input logic [axl_bank_pkg::WaitIdxW-1:0] rp_idx_i,  // its entry
    input axl_bank_pkg::axl_bk_req_t rp_req_i,  // its request
    input axl_pkg::axl_resp_e rp_resp_i,  // failed refill of a parked atomic
    output logic rp_take_o,  // issued now
    // Scrub steps
    input logic scrub_valid_i,  // a scrub step waits
    input logic [SetW-1:0] scrub_set_i,  // its set
    input logic [WaySelW-1:0] scrub_way_i,  // its way
    input logic scrub_urgent_i,  // it goes ahead of requests
    output logic scrub_take_o,  // issued now
    // S3 feedback
    input logic s3_commit_i,  // oldest window request passed S3 or was parked
    input logic s3_squash_i,  // request in S3 squashed: S2 and S1 requests are killed
    input logic s3_wait_i,  // oldest window request squashed for a resource, not parked
    input logic res_evt_i,  // a resource was freed
    // Target load (FILL at S4)
    input logic tl_valid_i,  // load the sequencer
    input axl_bank_pkg::axl_bk_tgt_t [axl_bank_pkg::MaxTgt-1:0] tl_tgt_i,  // targets
    input logic [axl_bank_pkg::TgtCntW-1:0] tl_cnt_i,  // number of targets
    input logic [axl_pkg::LineAddrW-1:0] tl_line_i,  // installed line
    input logic [axl_pkg::WayW-1:0] tl_way_i,  // its way
    input axl_pkg::axl_resp_e tl_resp_i,  // refill response
    // S1 output
    output logic s1_valid_o,  // an operation enters S2
    output axl_bank_pkg::axl_bk_op_t s1_op_o,  // the operation
    output logic s1_is_req_o,  // it is a request
    // Reset sweep and status
    output logic sweep_en_o,  // sweep writes this cycle
    output logic [SetW-1:0] sweep_set_o,  // set being swept
    output logic [SetW+WaySelW-1:0] sweep_addr_o,  // data line being swept: {set, way}
    output logic win_empty_o,  // no request stored
    output logic tgt_empty_o  // no target pending
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  localparam int unsigned Sets = cfg_sets(Cfg);
  localparam int unsigned SetLo = cfg_bank_sel_w(Cfg);
  localparam int unsigned SweepW = SetW + WaySelW;
  localparam logic [SweepW-1:0] SweepLast = SweepW'(Sets * Cfg.NumWays - 1);
  localparam logic [SweepW-1:0] SweepOne = 1;
  localparam int unsigned WinCntW = $clog2(WinDepth + 1);
  localparam logic [WinIdxW-1:0] WinIdxOne = 1;
  localparam logic [WinCntW-1:0] WinCntOne = 1;
  localparam logic [TgtCntW-1:0] TgtOne = 1;

  // ---------------------------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------------------------
  // The sweep walks {set, way}: the data line of every way, and the tags of every way of the set
  // (rewritten once per way, which is harmless).
  logic              sweeping_q;
  logic [SweepW-1:0] sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sweep
    if (!rst_ni) begin
      sweeping_q <= 1'b1;
      sweep_q    <= '0;
    end else if (sweeping_q) begin
      sweep_q <= sweep_q + SweepOne;
      if (sweep_q == SweepLast) sweeping_q <= 1'b0;
    end
  end

  assign sweep_en_o   = sweeping_q;
  assign sweep_set_o  = sweep_q[SweepW-1:WaySelW];
  assign sweep_addr_o = sweep_q;

  // ---------------------------------------------------------------------------------------------
  // Request window
  // ---------------------------------------------------------------------------------------------
  axl_bk_req_t [WinDepth-1:0] win_q;
  logic [WinIdxW-1:0] head_q, head_d;
  logic [WinCntW-1:0] cnt_q, cnt_d;  // stored entries
  logic [WinCntW-1:0] iss_q, iss_d;  // stored entries issued and not committed
  logic wait_q, wait_d;
  logic                      push;
  logic        [WinIdxW-1:0] tail;
  logic        [WinIdxW-1:0] iss_idx;
  logic                      req_avail;
  axl_bk_req_t               cand;  // request S1 would issue
  logic                      amo_hold;
  logic                      bypass;
  logic                      issue_req;
  logic                      issue_win;  // request from the window or req_i
  logic                      issue_rp;  // replay from the wait table
  logic                      rp_amo_hold;
  logic                      land_hold;  // cand may not read its tags: a write of another set lands
  logic                      rp_land_hold;  // the same for the replay
  logic                      fill_want;  // a FILL could issue but for a landing tag write
  logic                      req_slot;  // S1 may issue a request this cycle

  assign req_ready_o = !sweeping_q && (cnt_q < WinCntW'(WinDepth));
  assign push = req_valid_i && req_ready_o;
  assign tail = head_q + WinIdxW'(cnt_q);
  assign iss_idx = head_q + WinIdxW'(iss_q);
  assign bypass = (iss_q == cnt_q);
  assign req_avail = bypass ? push : 1'b1;
  assign cand = bypass ? req_i : win_q[iss_idx];
  // An atomic is held for one cycle while an atomic is in S2. Of the same set, it then reaches S3
  // with the older one in S5 and is exempt from its hazard (forwarding); of any set, it writes
  // its line into the merge buffer at S5 a cycle after the older one's result word at S6, so the
  // S3 clash check (one merge-buffer write per cycle) never replays it.
  assign amo_hold = (cand.op == AXL_OP_ATOMIC) && s2_amo_i;
  assign rp_amo_hold = (rp_req_i.op == AXL_OP_ATOMIC) && s2_amo_i;
  // Same shape as the atomic hold: a set compare against a register, in parallel with it. A
  // FILL that waits only for a landing write holds the requests too, so that no operation that
  // writes a tag issues while it waits: a write issued at S1 in cycle c lands in c + 4, so the
  // landings stop within four cycles and the FILL issues; requests of the landing set cannot
  // keep the tag array written in every cycle and the FILL out.
  assign land_hold = tag_blocked_i &&
                     (fill_want || (cand.addr[OffW+SetLo+:SetW] != tag_land_set_i));
  assign rp_land_hold = tag_blocked_i &&
                        (fill_want || (rp_req_i.addr[OffW+SetLo+:SetW] != tag_land_set_i));

  always_comb begin : p_win_next
    head_d = head_q;
    cnt_d  = cnt_q + WinCntW'(push);
    iss_d  = iss_q + WinCntW'(issue_win);
    if (s3_commit_i) begin
      head_d = head_q + WinIdxOne;
      cnt_d  = cnt_d - WinCntOne;
      iss_d  = iss_d - WinCntOne;
    end
    if (s3_squash_i) iss_d = '0;
  end

  always_comb begin : p_wait_next
    wait_d = wait_q;
    if (s3_wait_i) wait_d = 1'b1;
    if (res_evt_i) wait_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_win_ctrl
    if (!rst_ni) begin
      head_q <= '0;
      cnt_q  <= '0;
      iss_q  <= '0;
      wait_q <= 1'b0;
    end else begin
      head_q <= head_d;
      cnt_q  <= cnt_d;
      iss_q  <= iss_d;
      wait_q <= wait_d;
    end
  end

  // One clock-gated register group per entry, loaded by the push into it.
  for (genvar e = 0; e < WinDepth; e++) begin : gen_win
    axl_cg_reg #(
        .Width($bits(axl_bk_req_t))
    ) u_entry (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (push && (tail == WinIdxW'(unsigned'(e)))),
        .d_i        (req_i),
        .q_o        (win_q[e])
    );
  end

  assign win_empty_o = (cnt_q == '0);

  // ---------------------------------------------------------------------------------------------
  // Fill target sequencer
  // ---------------------------------------------------------------------------------------------
  axl_bk_tgt_t [   MaxTgt-1:0] tq_tgt_q;
  logic        [  TgtCntW-1:0] tq_next_q;  // next target to answer
  logic        [  TgtCntW-1:0] tq_end_q;  // number of targets
  logic        [LineAddrW-1:0] tq_line_q;
  logic        [     WayW-1:0] tq_way_q;
  axl_resp_e                   tq_resp_q;
  logic                        tq_pend;
  logic                        issue_tgt;

  assign tq_pend = (tq_next_q < tq_end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_tq_ctrl
    if (!rst_ni) begin
      tq_next_q <= '0;
      tq_end_q  <= '0;
    end else if (tl_valid_i) begin
      tq_next_q <= TgtOne;
      tq_end_q  <= tl_cnt_i;
    end else if (issue_tgt) begin
      tq_next_q <= tq_next_q + TgtOne;
    end
  end

  always_ff @(posedge clk_i) begin : p_tq_data
    if (tl_valid_i) begin
      tq_tgt_q  <= tl_tgt_i;
      tq_line_q <= tl_line_i;
      tq_way_q  <= tl_way_i;
      tq_resp_q <= tl_resp_i;
    end
  end

  assign tgt_empty_o = !tq_pend;

  // ---------------------------------------------------------------------------------------------
  // S1 arbitration
  // ---------------------------------------------------------------------------------------------
  logic fill_ok;
  logic fq_ok;
  logic issue_fill;
  logic issue_fq;
  logic issue_scrub;
  logic issue_mrsp;
  logic issue_crit;

  // A FILL with an error that must push pending write bytes checks its write-back entry at S3.
  // The head's MSHR answers its primary read first (CRIT).
  assign fq_ok = fq_valid_i && !fq_crit_pend_i;
  // A FILL writes its tag entry into the set word it reads at S1: no FILL while the tag array is
  // written (tag_blocked_i), as for scrub steps and requests of other sets.
  assign fill_want = !fill_busy_i && !tq_pend && rsp_room_i &&
                     (fq_ok || (!fq_valid_i && si_valid_i));
  assign fill_ok = fill_want && !tag_blocked_i;
  assign issue_tgt = !sweeping_q && tq_pend && rsp_room_i;
  assign issue_crit = !sweeping_q && !issue_tgt && crit_valid_i && rsp_room_i;
  assign issue_fill = !sweeping_q && !issue_tgt && !issue_crit && fill_ok;
  assign issue_fq = issue_fill && fq_valid_i;
  assign crit_take_o = issue_crit;
  // A maintenance response goes ahead of requests, so that live traffic cannot hold back the
  // completion of a clean (and its write-back entry, which stays taken until this issue).
  assign issue_mrsp = !sweeping_q && !issue_tgt && !issue_crit && !issue_fill && mrsp_valid_i &&
                      rsp_room_i;
  // A replay goes ahead of new requests; it is not held by the window's wait. A replay held by
  // a landing tag write of another set holds the window requests too, so that a window request
  // never passes an eligible replay for want of a tag read.
  assign req_slot   = !sweeping_q && !issue_tgt && !issue_crit && !issue_fill && !issue_mrsp &&
                      !force_bubble_i && rsp_room_i && !scrub_urgent_i;
  assign issue_rp = req_slot && rp_valid_i && !rp_amo_hold && !rp_land_hold;
  assign issue_win = req_slot && !issue_rp && !(rp_valid_i && rp_land_hold) && !wait_q &&
                     req_avail && !amo_hold && !land_hold;
  assign issue_req = issue_rp || issue_win;
  assign rp_take_o = issue_rp;
  assign issue_scrub = !sweeping_q && !issue_tgt && !issue_crit && !issue_fill && !issue_mrsp &&
                       !issue_req && !force_bubble_i && !tag_blocked_i && scrub_valid_i;
  assign mrsp_take_o = issue_mrsp;
  assign scrub_take_o = issue_scrub;
  assign si_take_o = issue_fill && !fq_valid_i;
  assign s1_mshr_o = issue_crit ? crit_mshr_i : fq_valid_i ? fq_mshr_i : si_idx_i;

  // Secondary targets are reads only: `is_pf` of the record is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_bk_tgt_t t;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : p_s1_op
    t = tq_tgt_q[tq_next_q];
    s1_op_o = '0;
    if (issue_tgt) begin
      s1_op_o.kind     = AXL_BK_TGT;
      s1_op_o.req.op   = AXL_OP_READ;
      s1_op_o.req.addr = {tq_line_q, OffW'(0)};
      s1_op_o.req.src  = t.src;
      s1_op_o.req.tag  = t.tag;
      s1_op_o.req.excl = t.exokay;  // an exclusive read target: answered exokay
      s1_op_o.resp     = tq_resp_q;
      s1_op_o.way      = tq_way_q;
    end else if (issue_crit) begin
      s1_op_o.kind     = AXL_BK_CRIT;
      s1_op_o.req.op   = AXL_OP_READ;
      s1_op_o.req.addr = {s1_mshr_line_i, OffW'(0)};
      s1_op_o.mshr     = crit_mshr_i;
    end else if (issue_fill) begin
      s1_op_o.kind      = AXL_BK_FILL;
      s1_op_o.req.addr  = {s1_mshr_line_i, OffW'(0)};
      s1_op_o.mshr      = s1_mshr_o;
      s1_op_o.self_fill = !issue_fq;
      s1_op_o.resp      = issue_fq ? fq_resp_i : AXL_RESP_OKAY;
    end else if (issue_mrsp) begin
      s1_op_o.kind    = AXL_BK_MRSP;
      s1_op_o.req.op  = mrsp_i.op;
      s1_op_o.req.src = AXL_SRC_MAINT;
      s1_op_o.req.tag = mrsp_i.tag;
      s1_op_o.resp    = mrsp_i.resp;
    end else if (issue_scrub) begin
      s1_op_o.kind                       = AXL_BK_SCRUB;
      s1_op_o.req.addr[OffW+SetLo+:SetW] = scrub_set_i;
      s1_op_o.way[WaySelW-1:0]           = scrub_way_i;
    end else if (issue_rp) begin
      s1_op_o.kind   = AXL_BK_REQ;
      s1_op_o.req    = rp_req_i;
      s1_op_o.replay = 1'b1;
      s1_op_o.wt     = rp_idx_i;
      s1_op_o.resp   = rp_resp_i;
    end else begin
      s1_op_o.kind = AXL_BK_REQ;
      s1_op_o.req  = cand;
      s1_op_o.win  = iss_idx;
    end
  end

  assign s1_valid_o  = issue_tgt || issue_crit || issue_fill || issue_mrsp || issue_req ||
                       issue_scrub;
  assign s1_is_req_o = issue_req;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ASSERT(a_iss_le_cnt, iss_q <= cnt_q)
  `AXL_ASSERT(a_cnt_bound, cnt_q <= WinCntW'(WinDepth))
  `AXL_ASSERT_NEVER(a_commit_and_squash, s3_commit_i && s3_squash_i)
  `AXL_ASSERT(a_commit_issued, s3_commit_i |-> (iss_q != '0))
  `AXL_ASSERT_NEVER(a_load_busy, tl_valid_i && tq_pend)
  `AXL_ASSERT_ONEHOT0(a_issue_onehot, {issue_tgt, issue_crit, issue_fill, issue_mrsp, issue_req,
                                       issue_scrub})
  `AXL_ASSERT_NEVER(a_fill_crit_owed, issue_fq && fq_crit_pend_i)
  // While a tag write lands, the only operations that read their tags are requests of its set.
  `AXL_ASSERT_NEVER(a_land_fill_scrub, tag_blocked_i && (issue_fill || issue_scrub))
  `AXL_ASSERT(
      a_land_req_set,
      (tag_blocked_i && issue_req) |-> (s1_op_o.req.addr[OffW+SetLo+:SetW] == tag_land_set_i))
  // The store entry offered with a waiting request may change (an entry freed meanwhile): the
  // rest of the record is stable.
`ifndef AXL_ASSERT_OFF
  axl_bk_req_t chk_req;
  always_comb begin : p_chk_req
    chk_req    = req_i;
    chk_req.wd = '0;
  end
`endif
  `AXL_ASSERT_HANDSHAKE(a_req_stable, req_valid_i, req_ready_o, chk_req)
  `AXL_ASSERT_KNOWN(a_known, {req_ready_o, s1_valid_o, sweep_en_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
