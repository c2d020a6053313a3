// S3 decision of the bank pipeline: what the operation in S3 does in S4 to S6, or whether it is
// squashed and replayed.
//
// Inputs are the registered lookups of S2 (MSHR match, reserved ways, write-back match), the
// decoded tags and hit vector of S3, the victim of axl_repl, and the resources reserved by the
// operations in S4 to S6. A request is squashed when its set equals the set of an operation in
// S4, S5 or S6 that changes what a lookup of the set sees (set hazard; an atomic is exempt from
// an atomic hit on its own line in S5 or S6, whose result reaches it through the merge buffer),
// or when a resource or an install it needs is missing, or its line has a parked request
// (wait_o, with the events that end the wait in wake_o). A scrub step with a set hazard is dropped
// (scrub_done_o low) and issued again by the scrubber. A correctable tag error found by a
// request or scrub step that writes no tag is corrected in place (fix_we).
// Combinational; the bank registers dec_o into S4.
`include "axl_assert.svh"

module axl_bank_ctl #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned NumMshr = Cfg.NumMshr,
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg),
    localparam int unsigned WayW = axl_pkg::cfg_way_w(Cfg),
    localparam int unsigned MshrCntW = $clog2(Cfg.NumMshr + 1),
    localparam int unsigned WbCntW = $clog2(Cfg.NumWb + 1),
    localparam int unsigned WmbDepth = axl_bank_pkg::wmb_depth(Cfg),
    localparam int unsigned WmbCntW = $clog2(WmbDepth + 1)
) (
    input logic clk_i,  // clock (assertions only)
    input logic rst_ni,  // reset (assertions only)
    // Operation in S3
    input logic s3_valid_i,  // an operation is in S3
    // Fields of the operation, of the configuration and of the victim entry that S3 does not
    // need (window index, data, other CSRs) are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_bank_pkg::axl_bk_op_t s3_op_i,  // the operation
    /* verilator lint_on UNUSEDSIGNAL */
    // Tags
    input axl_bank_pkg::axl_bk_tag_t [Ways-1:0] ent_i,  // decoded entries
    input logic [Ways-1:0] hit_i,  // hit vector
    input logic [WayW-1:0] hit_way_i,  // hit way
    input logic hit_any_i,  // a way hits
    // MSHR file
    input logic [NumMshr-1:0] mshr_hit_i,  // entry of the line
    input logic [Ways-1:0] mshr_resv_i,  // ways reserved in the set
    output logic [axl_pkg::MshrIdxW-1:0] mshr_idx_o,  // index of the matching entry
    input logic mshr_full_i,  // that entry has no free target
    input logic mshr_has_rd_i,  // that entry has a read target
    input logic mshr_pf_i,  // that entry is a prefetch
    input logic [MshrCntW-1:0] mshr_free_i,  // free entries
    input logic fill_pend_i,  // the MSHR of the FILL in S3 holds pending write bytes
    input logic s4_mrg_wr_i,  // S4 merges write bytes into that MSHR
    // Write-back buffer
    input logic [axl_pkg::MaxWb-1:0] wb_match_i,  // entries of the line
    input logic [WbCntW-1:0] wb_free_i,  // free entries
    input logic wb_busy_i,  // an entry of the line is not yet acknowledged
    input logic sync_busy_i,  // a SYNC is pending in the buffer or in S4, S5
    // Replacement
    output logic [Ways-1:0] cand_o,  // ways that may be chosen
    output logic [Ways-1:0] invalid_o,  // ways without a valid line
    input logic [WayW-1:0] victim_i,  // chosen way
    input logic victim_ok_i,  // a way could be chosen
    // Reservations of the operations in S4 and S5
    input logic s4_alloc_i,  // S4 allocates an MSHR
    input logic [1:0] wb_resv_i,  // S4, S5 push a write-back
    input logic [1:0] wmb_resv_i,  // S4, S5 write a line into the merge buffer
    input logic s4_amo_i,  // S4 holds an atomic (merge-buffer write at S6)
    input logic [WmbCntW-1:0] wmb_count_i,  // merge-buffer entries held
    // Set hazard: operations in S4, S5, S6 that change the lookup of their set
    input logic [2:0] hz_valid_i,  // stage holds such an operation
    input logic [2:0][SetW-1:0] hz_set_i,  // its set
    input logic [2:0] hz_amo_i,  // stage holds an atomic hit on the line of S3
    // Atomic miss whose refill failed
    input logic amo_err_i,  // the refill of the line of S3 failed for a waiting atomic
    input axl_pkg::axl_resp_e amo_err_resp_i,  // its response
    input logic amo_busy_i,  // no atomic miss entry is free (axl_amo)
    // Wait table: the op in S3 follows a parked request of its line (not for a replay)
    input logic behind_i,  // a parked entry matches
    // Exclusive reservation of the request in S3
    input logic excl_pass_i,  // its (port, slot) entry is valid and holds its line
    // Tag errors of the set in S3
    input logic terr_any_i,  // a way has a tag error
    input logic [WayW-1:0] terr_way_i,  // lowest such way
    input logic [Ways-1:0] terr_uncorr_i,  // ways with an uncorrectable error
    // Configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_csr_t csr_i,  // partition and scratchpad ways
    /* verilator lint_on UNUSEDSIGNAL */
    input axl_pkg::axl_mnt_range_t mnt_range_i,  // range of requests with range_match
    // Decision
    output logic squash_o,  // request squashed
    output logic wait_o,  // squashed for a resource
    output logic commit_o,  // request passed S3
    output logic keep_o,  // squashed, but its MSHR allocation goes on to S4
    output axl_bank_pkg::axl_bk_wake_t wake_o,  // wait_o: the events that end the wait
    output logic scrub_done_o,  // scrub step passed S3
    output logic fill_drop_o,  // FILL dropped for want of a write-back entry; issued again
    output axl_bank_pkg::axl_bk_dec_t dec_o  // action for S4 and S5
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  localparam int unsigned SetLo = cfg_bank_sel_w(Cfg);

  // Way index at record width.
  function automatic logic [axl_pkg::WayW-1:0] rec_way(logic [WayW-1:0] w);
    logic [axl_pkg::WayW-1:0] r;
    r = '0;
    r[WayW-1:0] = w;
    return r;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  axl_bk_req_t                 req;
  logic        [LineAddrW-1:0] line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     SetW-1:0] set;
  logic                        is_req;
  logic                        hazard;
  logic                        hit_any;
  logic                        mshr_any;
  logic        [    PartW-1:0] part;
  logic        [     Ways-1:0] allowed;
  logic        [     Ways-1:0] not_spm;
  // The victim's prefetch flag does not matter for the eviction.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_bk_tag_t                 victim_ent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        victim_dirty;
  axl_bk_tag_t                 hit_ent;
  logic                        mshr_room;
  logic                        pf_room;
  logic                        wb_room;
  logic                        wmb_room;
  logic                        full_line;
  logic                        demand;
  logic                        no_cache_way;

  assign hit_any   = hit_any_i;
  assign req       = s3_op_i.req;
  assign line      = req.addr[AddrW-1:OffW];
  assign set       = line[SetLo+:SetW];
  assign is_req    = s3_valid_i && (s3_op_i.kind == AXL_BK_REQ);
  assign hit_ent   = hit_entry(ent_i, hit_i);
  assign full_line = req.full_line;
  assign demand    = (req.op == AXL_OP_READ) || (req.op == AXL_OP_WRITE);

  // An atomic in S3 does not wait for an atomic hit on its own line in S5 or S6: that result is
  // written into the merge buffer at S6, before this atomic looks the line up at its S5.
  always_comb begin : p_hazard
    logic amo_s3;
    amo_s3 = (s3_op_i.kind == AXL_BK_REQ) && (req.op == AXL_OP_ATOMIC);
    hazard = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      if (hz_valid_i[k] && (hz_set_i[k] == set) && !(amo_s3 && (k > 0) && hz_amo_i[k])) begin
        hazard = 1'b1;
      end
    end
  end

  axl_prio_enc #(
      .N(NumMshr)
  ) u_mshr_enc (
      .in_i   (mshr_hit_i),
      .idx_o  (mshr_idx_o[idx_w(NumMshr)-1:0]),
      .valid_o(mshr_any)
  );
  if (idx_w(NumMshr) < MshrIdxW) begin : gen_mshr_idx_pad
    assign mshr_idx_o[MshrIdxW-1:idx_w(NumMshr)] = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Victim candidates: the partition's ways minus scratchpad ways (all cache ways when the
  // partition mask is empty), minus the ways reserved by an MSHR of the set.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_cand
    part    = (32'(req.part) < Cfg.NumParts) ? req.part : '0;
    not_spm = ~csr_i.spm_ways[Ways-1:0];
    allowed = csr_i.part_ways[part][Ways-1:0] & not_spm;
    if (allowed == '0) allowed = not_spm;
    cand_o = allowed & ~mshr_resv_i;
    no_cache_way = (not_spm == '0);
    for (int unsigned w = 0; w < Ways; w++) begin
      invalid_o[w] = !ent_i[w].valid;
    end
  end

  assign victim_ent   = ent_i[victim_i];
  assign victim_dirty = victim_ent.valid && victim_ent.dirty;

  // ---------------------------------------------------------------------------------------------
  // Resources left after the reservations of S4 and S5
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_room
    int unsigned mshr_left;
    mshr_left = 32'(mshr_free_i) - 32'(s4_alloc_i);
    mshr_room = (mshr_left > 0);
    pf_room   = (mshr_left > 32'(csr_i.pf_mshr_reserve));
    wb_room   = (32'(wb_free_i) > 32'(wb_resv_i[0]) + 32'(wb_resv_i[1]));
    wmb_room  = (WmbDepth - 32'(wmb_count_i) > unsigned'($countones(wmb_resv_i)));
  end

  // ---------------------------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------------------------
  logic         need_wait;
  logic         replay_err;
  logic         keep;
  logic         amo_clash;
  logic         alloc_ok;
  axl_bk_dec_t  d;
  axl_bk_dec_t  dd;  // demand read, write, prefetch
  logic         dd_wait;
  axl_bk_wake_t dd_wake;
  axl_bk_wake_t dm_wake;
  axl_bk_wake_t da_wake;
  axl_bk_wake_t alloc_wake;  // what a miss without its resources waits for
  axl_bk_wake_t wake;
  axl_bk_dec_t  dm;  // maintenance
  logic         dm_wait;
  axl_bk_dec_t  ds;  // scratchpad
  logic         ds_wait;
  axl_bk_dec_t  da;  // atomic
  logic         da_wait;
  logic         da_keep;

  assign alloc_ok   = mshr_room && victim_ok_i && (wb_room || !victim_dirty);
  // A parked atomic whose own refill failed is replayed with that response.
  assign replay_err = s3_op_i.replay && (s3_op_i.resp != AXL_RESP_OKAY);

  // A missing MSHR or victim way is freed by an install; a missing write-back entry by the
  // memory side.
  always_comb begin : p_alloc_wake
    alloc_wake      = '0;
    alloc_wake.fill = !mshr_room || !victim_ok_i;
    alloc_wake.wb   = mshr_room && victim_ok_i;
  end

  // Allocation of an MSHR for a miss; shared by reads, allocating writes and prefetches.
  // Allocation of an MSHR for a miss: the victim way is reserved and invalidated at S4; a dirty
  // victim is read at S4 and pushed at S5. A write is acknowledged (its bytes are the MSHR's
  // pending data); a full-line write needs no refill.
  function automatic axl_bk_dec_t alloc_dec(logic pf, logic wr, logic full);
    axl_bk_dec_t r;
    r             = '0;
    r.act         = AXL_ACT_ALLOC;
    r.way         = rec_way(victim_i);
    r.upd         = 1'b1;
    r.tag_we      = 1'b1;  // the victim way becomes invalid (also clears a bad tag)
    r.data_rd     = victim_dirty;
    r.victim_wb   = victim_dirty;
    r.wb_push     = victim_dirty;
    r.victim_line = victim_ent.line;
    r.wmb_drop    = 1'b1;
    r.need_refill = !(wr && full);
    r.is_pf       = pf;
    r.wb_match    = wb_match_i;
    r.rsp         = wr;
    r.occ_dec     = victim_ent.valid;
    r.occ_part    = victim_ent.part;
    return r;
  endfunction

  // Demand reads, writes and prefetches. A full-line write hit does not read the line it replaces.
  always_comb begin : p_dec_demand
    dd      = '0;
    dd_wait = 1'b0;
    dd_wake = '0;
    if (hit_any) begin
      dd.way               = rec_way(hit_way_i);
      dd.data_rd           = !((req.op == AXL_OP_WRITE) && full_line);
      dd.plru_upd          = 1'b1;
      dd.rsp               = 1'b1;
      dd.pf_hit            = hit_ent.prefetched && demand;
      dd.tag_wr            = hit_ent;
      dd.tag_wr.prefetched = 1'b0;
      dd.tag_we            = hit_ent.prefetched;
      if (req.op == AXL_OP_PREFETCH) begin
        dd = '0;
        dd.act = AXL_ACT_PF_DONE;
        dd.rsp = 1'b1;
      end else if (req.op == AXL_OP_WRITE) begin
        dd.act          = AXL_ACT_WR_HIT;
        dd.wmb_wr       = 1'b1;
        dd.tag_wr.dirty = 1'b1;
        dd.tag_we       = !hit_ent.dirty || hit_ent.prefetched;
        dd_wait         = !wmb_room;
        dd_wake.wmb     = 1'b1;
      end else begin
        dd.act = AXL_ACT_RD_HIT;
      end
      dd.upd = dd.tag_we;
    end else if (mshr_any) begin
      dd.mshr    = mshr_idx_o;
      dd.mshr_pf = mshr_pf_i;
      dd.upd     = 1'b1;
      if (req.op == AXL_OP_PREFETCH) begin
        dd     = '0;
        dd.act = AXL_ACT_PF_DONE;
        dd.rsp = 1'b1;
      end else if (req.op == AXL_OP_WRITE) begin
        dd.act       = AXL_ACT_MERGE_WR;
        dd.rsp       = 1'b1;
        dd_wait      = mshr_has_rd_i;
        dd_wake.line = 1'b1;
      end else begin
        dd.act       = AXL_ACT_MERGE_RD;
        dd_wait      = mshr_full_i;
        dd_wake.line = 1'b1;
      end
    end else if ((req.op == AXL_OP_WRITE) && !req.alloc) begin
      dd.act     = AXL_ACT_WR_AROUND;
      dd.upd     = 1'b1;
      dd.wb_push = 1'b1;
      dd.rsp     = 1'b1;
      dd_wait    = !wb_room;
      dd_wake.wb = 1'b1;
    end else if (req.op == AXL_OP_PREFETCH) begin
      // A prefetch allocates only while more than csr_i.pf_mshr_reserve MSHRs are free; else it
      // is dropped (also without a victim or write-back entry) and answered pf_drop.
      dd.act     = AXL_ACT_PF_DONE;
      dd.rsp     = 1'b1;
      dd.pf_drop = 1'b1;
      if (pf_room && alloc_ok && !no_cache_way) begin
        dd = alloc_dec(1'b1, 1'b0, 1'b0);
      end
    end else if (no_cache_way) begin
      // Every way is scratchpad: nothing can be allocated.
      dd.act      = AXL_ACT_ERR_RSP;
      dd.rsp      = 1'b1;
      dd.rsp_resp = AXL_RESP_SLVERR;
    end else begin
      dd      = alloc_dec(1'b0, req.op == AXL_OP_WRITE, full_line);
      dd_wait = !alloc_ok;
      dd_wake = alloc_wake;
    end
  end

  // Maintenance by address (the hit way) or by set and way (req.way). A set/way request with
  // range_match (filtered range walk) acts only on a line whose address, rebuilt from its tag
  // and set, lies in the maintenance range; any other way is answered without a state change.
  always_comb begin : p_dec_maint
    logic        [WayW-1:0] w;
    axl_bk_tag_t            e;
    logic                   present;
    logic                   in_range;
    logic                   clean;
    logic                   inval;
    w            = req.setway ? req.way[WayW-1:0] : hit_way_i;
    e            = req.setway ? ent_i[req.way[WayW-1:0]] : hit_ent;
    in_range     = (e.line >= mnt_range_i.line_lo) && (e.line <= mnt_range_i.line_hi);
    present      = (req.setway ? e.valid : hit_any) && (!req.part_match || (e.part == req.part));
    present      = present && (!req.range_match || in_range);
    clean        = (req.op != AXL_OP_INVAL);
    inval        = (req.op != AXL_OP_CLEAN);
    dm           = '0;
    dm.act       = AXL_ACT_MAINT;
    dm.rsp       = 1'b1;
    dm.way       = rec_way(w);
    // A line in flight is handled after its install.
    dm_wait      = req.setway ? mshr_resv_i[w] : mshr_any;
    dm_wake      = '0;
    dm_wake.set  = req.setway;
    dm_wake.line = !req.setway;
    if (present && !dm_wait) begin
      dm.victim_wb    = e.dirty && clean;
      dm.wb_push      = dm.victim_wb;
      dm.data_rd      = dm.victim_wb;
      dm.victim_line  = e.line;
      dm.tag_we       = inval || dm.victim_wb;
      dm.tag_wr       = inval ? '0 : e;
      dm.tag_wr.dirty = 1'b0;
      dm.wmb_drop     = inval;
      dm.occ_dec      = inval;
      dm.occ_part     = e.part;
      dm.upd          = dm.tag_we;
      // A pushed line is answered when the memory side acknowledges its write-back (MRSP). A
      // clean line by address whose write-back is still in flight (an older clean or eviction
      // pushed it) is answered once that write-back is acknowledged: it waits, as an absent one.
      dm.rsp          = !dm.victim_wb;
      dm_wait         = dm.victim_wb ? !wb_room : (clean && !req.setway && wb_busy_i);
      dm_wake         = '0;
      dm_wake.wb      = 1'b1;
    end else if (!req.setway && !hit_any && !mshr_any && clean && wb_busy_i) begin
      // The newest data of an absent line is in the write-back buffer (a victim or a write
      // around): the clean is answered once that write-back is acknowledged.
      dm_wait    = 1'b1;
      dm_wake    = '0;
      dm_wake.wb = 1'b1;
    end
  end

  // Scratchpad access at (set, req.way): no tag lookup; DECERR outside the scratchpad ways.
  always_comb begin : p_dec_spm
    ds      = '0;
    ds_wait = 1'b0;
    ds.rsp  = 1'b1;
    if ((32'(req.way) >= Ways) || !csr_i.spm_ways[req.way]) begin
      ds.act      = AXL_ACT_ERR_RSP;
      ds.rsp_resp = AXL_RESP_DECERR;
    end else begin
      ds.way     = req.way;
      ds.data_rd = !((req.op == AXL_OP_SPM_WRITE) && full_line);  // it replaces the line
      if (req.op == AXL_OP_SPM_WRITE) begin
        ds.act    = AXL_ACT_WR_HIT;
        ds.wmb_wr = 1'b1;
        ds_wait   = !wmb_room;
      end else begin
        ds.act = AXL_ACT_RD_HIT;
      end
    end
  end

  // Atomic: a hit reads the line at S4, answers with it at S5 and writes the result into the
  // merge buffer at S6; the set hazard locks the line meanwhile. A miss allocates an MSHR
  // without target and waits for the install, then runs as a hit.
  always_comb begin : p_dec_amo
    da      = '0;
    da_wait = 1'b0;
    da_keep = 1'b0;
    da_wake = '0;
    if (hit_any) begin
      da.act               = AXL_ACT_AMO;
      da.way               = rec_way(hit_way_i);
      da.data_rd           = 1'b1;
      da.plru_upd          = 1'b1;
      da.rsp               = 1'b1;
      da.amo               = 1'b1;
      da.upd               = 1'b1;
      da.tag_wr            = hit_ent;
      da.tag_wr.dirty      = 1'b1;
      da.tag_wr.prefetched = 1'b0;
      da.tag_we            = !hit_ent.dirty || hit_ent.prefetched;
      da_wait              = !wmb_room;
      da_wake.wmb          = 1'b1;
    end else if (mshr_any) begin
      da_wait      = 1'b1;
      da_wake.line = 1'b1;
    end else if (amo_err_i || replay_err) begin
      // The refill of the line this atomic allocated failed: answer with its response.
      da.act      = AXL_ACT_ERR_RSP;
      da.rsp      = 1'b1;
      da.rsp_resp = replay_err ? s3_op_i.resp : amo_err_resp_i;
    end else if (no_cache_way) begin
      da.act      = AXL_ACT_ERR_RSP;
      da.rsp      = 1'b1;
      da.rsp_resp = AXL_RESP_SLVERR;
    end else begin
      da = alloc_dec(1'b0, 1'b0, 1'b0);
      da.rsp = 1'b0;
      da_wait = 1'b1;
      da_keep = alloc_ok && !amo_busy_i;
      // After its allocation the atomic waits for the install of its line.
      // With every atomic miss entry of the atomic unit taken, it waits until one is free.
      da_wake = !alloc_ok ? alloc_wake : amo_busy_i ?
      '{amo: 1'b1, default: 1'b0}
      :
      '{line: 1'b1, default: 1'b0};
    end
  end

  always_comb begin : p_decide
    d         = '0;
    need_wait = 1'b0;
    keep      = 1'b0;
    wake      = '0;
    if (s3_valid_i && (s3_op_i.kind == AXL_BK_FILL)) begin
      d.act      = AXL_ACT_FILL;
      d.upd      = 1'b1;
      d.plru_upd = 1'b1;
      d.rsp      = 1'b1;
    end else if (s3_valid_i && (s3_op_i.kind == AXL_BK_TGT)) begin
      d.act      = AXL_ACT_TGT;
      d.exokay   = s3_op_i.req.excl;
      d.way      = s3_op_i.way;
      d.data_rd  = (s3_op_i.resp == AXL_RESP_OKAY);
      d.rsp      = 1'b1;
      d.rsp_resp = s3_op_i.resp;
    end else if (s3_valid_i && (s3_op_i.kind == AXL_BK_MRSP)) begin
      // Response of a clean whose write-back was acknowledged: no state change.
      d.act      = AXL_ACT_MNT_RSP;
      d.rsp      = 1'b1;
      d.rsp_resp = s3_op_i.resp;
    end else if (s3_valid_i && (s3_op_i.kind == AXL_BK_SCRUB) && !hazard) begin
      // Only lines that hold data are read: valid cache lines and scratchpad ways.
      d.act         = AXL_ACT_SCRUB;
      d.way         = s3_op_i.way;
      d.victim_line = ent_i[s3_op_i.way[WayW-1:0]].line;
      d.data_rd     = ent_i[s3_op_i.way[WayW-1:0]].valid || csr_i.spm_ways[s3_op_i.way];
    end else if (is_req) begin
      case (req.op)
        AXL_OP_READ, AXL_OP_WRITE, AXL_OP_PREFETCH: begin
          d         = dd;
          need_wait = dd_wait;
          wake      = dd_wake;
          if (req.excl && (req.op == AXL_OP_WRITE) && !excl_pass_i) begin
            // A failed exclusive write writes nothing and changes no state.
            d          = '0;
            d.act      = AXL_ACT_ERR_RSP;
            d.rsp      = 1'b1;
            d.rsp_resp = AXL_RESP_OKAY;
            need_wait  = 1'b0;
          end
          // An exclusive read sets its reservation; an exclusive write that passes is performed.
          d.exokay = req.excl && ((req.op == AXL_OP_READ) || excl_pass_i);
          d.upd    = d.upd || req.excl;
        end
        AXL_OP_CLEAN, AXL_OP_INVAL, AXL_OP_CLEAN_INVAL: begin
          d         = dm;
          need_wait = dm_wait;
          wake      = dm_wake;
        end
        AXL_OP_SPM_READ, AXL_OP_SPM_WRITE: begin
          d         = ds;
          need_wait = ds_wait;
          wake      = '{wmb: 1'b1, default: 1'b0};
          // Exclusive scratchpad accesses follow the rules of cacheable ones: a read of a
          // scratchpad way sets its reservation, a write without one writes nothing.
          if (req.excl && (req.op == AXL_OP_SPM_WRITE) && (ds.act != AXL_ACT_ERR_RSP) &&
              !excl_pass_i) begin
            d          = '0;
            d.act      = AXL_ACT_ERR_RSP;
            d.rsp      = 1'b1;
            d.rsp_resp = AXL_RESP_OKAY;
            need_wait  = 1'b0;
          end
          d.exokay = req.excl && (ds.act != AXL_ACT_ERR_RSP) &&
              ((req.op == AXL_OP_SPM_READ) || excl_pass_i);
          d.upd = d.upd || req.excl;
        end
        AXL_OP_SYNC: begin
          // Barrier: marks the write-backs not yet acknowledged at S5 and is answered by an MRSP
          // once they all are; one SYNC at a time.
          d.act     = AXL_ACT_SYNC;
          need_wait = sync_busy_i;
          wake.wb   = 1'b1;
        end
        AXL_OP_ATOMIC: begin
          d         = da;
          need_wait = da_wait;
          keep      = da_keep;
          wake      = da_wake;
        end
        default: begin
          // Encodings outside axl_op_e.
          d.act      = AXL_ACT_ERR_RSP;
          d.rsp      = 1'b1;
          d.rsp_resp = AXL_RESP_SLVERR;
        end
      endcase
      // A request whose line has a parked request waits behind it (order per line): no state
      // change, no allocation; it is replayed after the older ones.
      if (behind_i && !s3_op_i.replay) begin
        d         = '0;
        need_wait = 1'b1;
        keep      = 1'b0;
        wake      = '0;
      end
    end
  end

  // The merge buffer has one write port: a write merge or an atomic's line at S5 may not meet an
  // atomic's result word at S6 (S1 holds an atomic behind an atomic in S2, so this rarely fires).
  assign amo_clash = (d.wmb_wr || d.amo) && s4_amo_i;

  // In-place correction of a tag entry with a single-bit error, when the operation writes no
  // tag itself (a tag written by the operation carries the corrected entry anyway).
  logic fix_ok;
  assign fix_ok = terr_any_i && !terr_uncorr_i[terr_way_i];

  always_comb begin : p_fix
    dec_o = d;
    if ((commit_o || scrub_done_o) && !d.tag_we && fix_ok) begin
      dec_o.fix_we  = 1'b1;
      dec_o.fix_way = rec_way(terr_way_i);
      dec_o.tag_wr  = ent_i[terr_way_i];
    end
  end

  assign scrub_done_o = s3_valid_i && (s3_op_i.kind == AXL_BK_SCRUB) && !hazard;
  // A failed refill pushes the pending write bytes of its MSHR (also those merged by the write in
  // S4) into the write-back buffer at S5; without an entry beyond those reserved by S4 and S5 the
  // FILL does not go on to S4 (nothing has changed yet) and the fill queue head is issued again.
  assign fill_drop_o  = s3_valid_i && (s3_op_i.kind == AXL_BK_FILL) &&
                        (s3_op_i.resp != AXL_RESP_OKAY) && (fill_pend_i || s4_mrg_wr_i) && !wb_room;
  assign keep_o = is_req && keep && !hazard;
  assign wake_o = wake;

  assign squash_o = is_req && (hazard || amo_clash || need_wait);
  assign wait_o = is_req && !hazard && !amo_clash && need_wait;
  assign commit_o = is_req && !squash_o;

  // Entry of the hit way, selected by the one-hot hit vector (an AND-OR, without the encoder
  // and the binary multiplexer behind it: the tag compare is the longest input of S3). All zero
  // without a hit; the hit vector is one-hot for a request (a_hit_onehot).
  function automatic axl_bk_tag_t hit_entry(axl_bk_tag_t [Ways-1:0] ent, logic [Ways-1:0] hit);
    logic [$bits(axl_bk_tag_t)-1:0] r;
    r = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      r = r | ($bits(axl_bk_tag_t)'(ent[w]) & {$bits(axl_bk_tag_t) {hit[w]}});
    end
    return axl_bk_tag_t'(r);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ASSERT(a_hit_onehot, is_req |-> $onehot0(hit_i))
  `AXL_ASSERT(a_hit_not_in_mshr, is_req |-> !(hit_any && mshr_any))
  `AXL_ASSERT(a_keep_squash, keep_o |-> squash_o && wait_o)
  `AXL_ASSERT(a_range_setway, is_req && req.range_match |-> req.setway)
  /* verilator lint_on SYNCASYNCNET */

endmodule
