// Stream training: the stream table, the match stage (M) and the update stage (U).
//
// M compares the event against every entry in parallel (same page; start of the page after a
// confirmed ascending stream's page), forwards the entry that U writes in the same cycle,
// chooses the victim among the entries in use (invalid first, else least recently used) and the
// least recently hit entry that can give depth, and registers the one-hot destination. U reads
// the destination entry as it is now and applies training: a first miss allocates a stream
// that prefetches its next line at once, the next event sets the signed stride (up to
// MaxStride lines either way) and the start depth from the gap between the two events, later
// in-flight hits raise the depth under the budget (axl_pf_depth), and the demand's arrival in
// the page after a confirmed ascending stream's page moves the stream there, keeping the
// prefetch pointer that crossed before it. It writes the entry at the next edge. One
// event per cycle; M holds its event for one cycle when it could continue a stream that U is
// changing, or when no victim entry is free of U's write.
// Latency: an event in evt_i is in U one cycle later and visible in table_o two cycles later.
// Handshake: evt_valid_i/evt_ready_o, valid/ready; evt_ready_o depends on the event and the U
// registers. issue_i (from the issue unit) advances an entry's next pointer by its stride, into
// the page after for a confirmed ascending stream; the issue unit never issues from an entry in
// busy_o or hold_o.
`include "axl_assert.svh"

module axl_pf_train #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumStreams = Cfg.NumStreams  // table entries
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic en_i,  // off: table cleared, budget reset to budget_i
    // Register values in use (registered by axl_pf; a change of them clears the table)
    input logic [axl_pf_pkg::DepthW-1:0] max_depth_i,  // largest depth, 1 to MaxDepth
    input logic [axl_pf_pkg::DepthW-1:0] budget_i,  // line budget B, 1 to PfBudget
    input logic [NumStreams-1:0] use_i,  // entries in use (pf_streams)
    // Event from the intake stage
    input logic evt_valid_i,  // event valid
    output logic evt_ready_o,  // event taken
    input axl_pf_pkg::axl_pf_evt_t evt_i,  // event
    // Issue unit
    input logic [NumStreams-1:0] issue_i,  // entry issued a line
    input logic [NumStreams-1:0] idle_i,  // entry has none in flight
    output axl_pf_pkg::axl_pf_stream_t [NumStreams-1:0] table_o,  // stream table
    output logic [NumStreams-1:0] busy_o,  // entries U writes now
    output logic [NumStreams-1:0] alloc_o,  // entry gets a new stream
    output logic [NumStreams-1:0] hold_o  // entry issues nothing until it has no line in flight
);

  import axl_pkg::*;
  import axl_pf_pkg::*;

  localparam int unsigned Budget = Cfg.PfBudget;  // lines in flight, all streams
  localparam int unsigned MaxDepth = (Budget < MaxDepthCap) ? Budget : MaxDepthCap;  // one stream
  localparam logic [DepthW-1:0] MinDepthV = DepthW'(MinDepth);
  localparam logic [PageOffW-1:0] OffOne = 1;
  localparam logic [PageOffW-1:0] OffTop = PageOffW'(PageLines - 1);
  localparam logic [StrideW-1:0] StrideOne = 1;
  localparam logic [StrideW-1:0] StrideMax = StrideW'(MaxStride);
  localparam logic [AgeW-1:0] AgeMax = '1;

  // Table fields as separate registers: control fields reset, page, partition and hint written
  // under an enable. tab_q is their combined view.
  logic           [NumStreams-1:0]               valid_q;
  logic           [NumStreams-1:0]               conf_q;
  logic           [NumStreams-1:0]               crossed_q;
  logic           [NumStreams-1:0]               done_q;
  logic           [NumStreams-1:0][PageOffW-1:0] last_q;
  logic           [NumStreams-1:0][PageOffW-1:0] next_q;
  logic           [NumStreams-1:0][ StrideW-1:0] stride_q;
  logic           [NumStreams-1:0][  DepthW-1:0] depth_q;
  logic           [NumStreams-1:0][  DepthW-1:0] need_q;
  logic           [NumStreams-1:0][    AgeW-1:0] age_q;
  logic           [NumStreams-1:0][   PageW-1:0] page_q;
  logic           [NumStreams-1:0][   PartW-1:0] part_q;
  axl_pf_hint_e   [NumStreams-1:0]               hint_q;
  axl_pf_stream_t [NumStreams-1:0]               tab_q;
  axl_pf_stream_t [NumStreams-1:0]               tab_d;
  logic           [    DepthW-1:0]               free_q;  // budget not given to any stream
  logic           [    DepthW-1:0]               free_next;

  // One-hot selection of an entry.
  function automatic axl_pf_stream_t pick(axl_pf_stream_t [NumStreams-1:0] t,
                                          logic [NumStreams-1:0] sel);
    logic [$bits(axl_pf_stream_t)-1:0] r;
    r = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      r = r | ({$bits(axl_pf_stream_t) {sel[s]}} & $bits(axl_pf_stream_t)'(t[s]));
    end
    return axl_pf_stream_t'(r);
  endfunction

  // Page b follows page a (b == a + 1), without an adder: bit i of a + 1 is a[i] flipped by the
  // AND of a's lower bits, so a ^ b must equal that prefix AND. The prefix comes from a alone (a
  // table or U register), beside the event's arrival. The last page (a all ones) has no page
  // after it: a + 1 would wrap to page 0.
  function automatic logic page_follows(logic [PageW-1:0] a, logic [PageW-1:0] b);
    logic [PageW-1:0] carry;  // carry[i]: a[i-1:0] all ones
    carry[0] = 1'b1;
    for (int unsigned i = 1; i < PageW; i++) begin
      carry[i] = carry[i-1] && a[i-1];
    end
    return ((a ^ b) == carry) && !(&a);
  endfunction

  // Lowest set bit as a one-hot vector.
  function automatic logic [NumStreams-1:0] first_one(logic [NumStreams-1:0] v);
    logic [NumStreams-1:0] seen;
    seen = v;
    for (int unsigned s = 1; s < NumStreams; s = s * 2) begin
      seen = seen | (seen << s);
    end
    return seen & ~(seen << 1);
  endfunction

  // =============================================================================================
  // Update stage registers (loaded by M)
  // =============================================================================================
  logic                         u_valid_q;  // U writes u_dest_q this cycle
  // A stage payload, not a state machine: Yosys would extract it as one (its FSM optimization
  // did not finish on Gateway's whole top), so its encoding is kept as written.
  (* fsm_encoding = "none" *)
  axl_pf_act_e                  u_act_q;
  logic        [NumStreams-1:0] u_dest_q;  // one-hot destination entry
  logic        [NumStreams-1:0] u_lrh_q;  // one-hot entry that may give depth, or zero
  axl_pf_evt_t                  u_evt_q;

  // =============================================================================================
  // M: match, forwarding, victim and donor choice
  // =============================================================================================
  logic        [NumStreams-1:0] same_vec;  // valid entry of the event's page
  logic        [NumStreams-1:0] cont_vec;  // confirmed entry ending the previous page
  logic        [NumStreams-1:0] u_mask;  // entry U writes now: its table value is stale
  logic        [NumStreams-1:0] same_eff;
  logic        [NumStreams-1:0] cont_eff;
  logic                         fwd_same;  // the event is in the page U's entry will hold
  logic                         hold_cont;  // the event may continue the stream U is changing
  logic                         u_follows;  // the event's page is the one after U's event page
  logic        [NumStreams-1:0] inv_cand;  // invalid entries U does not write
  logic        [NumStreams-1:0] lru_cand;
  logic        [NumStreams-1:0] lru_oldest;
  logic        [NumStreams-1:0] victim;
  logic                         victim_any;
  logic        [NumStreams-1:0] lrh_cand;
  logic        [NumStreams-1:0] lrh_oldest;
  logic                         m_has_act;
  axl_pf_act_e                  m_act;
  logic        [NumStreams-1:0] m_dest;
  logic                         m_hold;  // keep the event in M for one cycle
  logic                         m_take;  // event leaves M (into U, or discarded without action)

  for (genvar s = 0; s < NumStreams; s++) begin : gen_match
    logic follows;  // the event's page is the one after the entry's page
    assign follows = page_follows(tab_q[s].page, evt_i.page);
    assign same_vec[s] = tab_q[s].valid && (tab_q[s].page == evt_i.page);
    assign cont_vec[s] = tab_q[s].valid && tab_q[s].conf && !tab_q[s].stride[StrideW-1] &&
        follows && (32'(tab_q[s].last) >= PageLines - CrossWin) && (32'(evt_i.off) < CrossWin);
  end

  assign u_mask = u_valid_q ? u_dest_q : '0;
  assign fwd_same = u_valid_q && (u_evt_q.page == evt_i.page);
  assign u_follows = page_follows(u_evt_q.page, evt_i.page);
  assign hold_cont = u_valid_q && u_follows && (32'(evt_i.off) < CrossWin);
  assign same_eff = fwd_same ? u_dest_q : (same_vec & ~u_mask);
  assign cont_eff = cont_vec & ~u_mask;

  assign inv_cand = ~u_mask & ~valid_q & use_i;
  assign lru_cand = ~u_mask & valid_q & use_i;
  assign victim = (inv_cand != '0) ? first_one(inv_cand) : lru_oldest;
  assign victim_any = (inv_cand != '0) || (lru_cand != '0);

  always_comb begin : p_m_act
    m_has_act = 1'b1;
    m_act     = AXL_PFA_SAME;
    m_dest    = same_eff;
    if (same_eff != '0) begin
      m_act  = AXL_PFA_SAME;
      m_dest = same_eff;
    end else if (cont_eff != '0) begin
      m_act  = AXL_PFA_CONT;
      m_dest = cont_eff;
    end else if (evt_i.kind == AXL_PFE_DEMAND_MISS) begin
      m_act  = AXL_PFA_ALLOC;
      m_dest = victim;
    end else begin
      // A hit event without a stream (replaced, or never trained) carries nothing to learn.
      m_has_act = 1'b0;
      m_dest    = '0;
    end
  end

  // Donor of depth: least recently hit valid entry, other than the destination, with a line
  // above its own need (above MinDepth once it has no line in flight), so that a stream that
  // raised its depth on late lines takes nothing that a stream running in time needs. U checks
  // the donor again, since U may be taking depth from it now.
  for (genvar s = 0; s < NumStreams; s++) begin : gen_lrh_cand
    assign lrh_cand[s] = tab_q[s].valid && !m_dest[s] &&
        (tab_q[s].depth > (idle_i[s] ? MinDepthV : tab_q[s].need));
  end

  assign m_hold = (hold_cont && (same_eff == '0)) ||
      ((same_eff == '0) && (cont_eff == '0) && (evt_i.kind == AXL_PFE_DEMAND_MISS) && !victim_any);
  assign evt_ready_o = !m_hold;
  assign m_take = en_i && evt_valid_i && !m_hold;

  axl_pf_age #(
      .N(NumStreams)
  ) u_lru (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .touch_valid_i(u_valid_q),
      .touch_i      (u_dest_q),
      .cand_i       (lru_cand),
      .oldest_o     (lru_oldest)
  );

  // The donor order counts in-flight hits only: a stream whose prefetches have arrived in time
  // for longest is the one most likely to hold more depth than it needs. A new stream counts
  // as just hit, so that it is not robbed before it has trained, and a donor counts as just hit
  // once it has given a line, so that successive lines come from successive streams instead of
  // draining one.
  logic                  lrh_touch;  // U's event is an in-flight hit, or a new stream
  logic                  take_steal;  // U moves a line of depth from the donor (U section)
  logic [NumStreams-1:0] lrh_touched;

  assign lrh_touch   = u_valid_q && ((u_act_q == AXL_PFA_ALLOC) ||
                                     (u_evt_q.kind == AXL_PFE_INFLIGHT_HIT));
  assign lrh_touched = (lrh_touch ? u_dest_q : '0) | ((u_valid_q && take_steal) ? u_lrh_q : '0);

  axl_pf_age #(
      .N(NumStreams)
  ) u_lrh (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .touch_valid_i(lrh_touched != '0),
      .touch_i      (lrh_touched),
      .cand_i       (lrh_cand),
      .oldest_o     (lrh_oldest)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_u_ctrl
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
    end else begin
      u_valid_q <= m_take && m_has_act;
    end
  end

  always_ff @(posedge clk_i) begin : p_u_data
    if (m_take && m_has_act) begin
      u_act_q  <= m_act;
      u_dest_q <= m_dest;
      u_lrh_q  <= lrh_oldest;
      u_evt_q  <= evt_i;
    end
  end

  // =============================================================================================
  // U: training and depth of the destination entry
  // =============================================================================================
  // Line offset plus a stride, signed, with the carry that tells it left the page.
  // Two's complement arithmetic on unsigned vectors throughout; the top bits of a result other
  // than zero mean that the line is outside the page.
  function automatic logic [DistW-1:0] step(logic [PageOffW-1:0] off, logic [StrideW-1:0] stride);
    logic [DistW-1:0] ext;
    ext = {{(DistW - StrideW) {stride[StrideW-1]}}, stride};
    return {2'b00, off} + ext;
  endfunction

  axl_pf_stream_t              cur;  // destination entry as it is now
  logic           [DepthW-1:0] lrh_depth;  // donor depth as it is now
  logic           [DepthW-1:0] lrh_need;  // donor need as it is now
  logic                        lrh_idle;  // donor has no line in flight
  logic                        lrh_any;
  logic                        u_alloc;
  logic                        u_cont;
  logic                        u_aggr;
  logic                        u_miss;  // the event is a demand miss
  logic           [ DistW-1:0] ev_dist;  // event offset less the demand pointer
  logic           [ DistW-1:0] dir_dist;  // ev_dist in the stream's direction
  logic                        near;  // 1 <= |ev_dist| <= MaxStride
  logic                        u_ahead;  // confirmed entry, event ahead in its direction
  logic                        u_confirm;  // entry not confirmed, event sets the stride
  logic                        u_far;  // entry not confirmed, event too far: start again
  logic                        u_back;  // confirmed, demand miss far behind
  logic                        u_idle;  // destination has no line in flight
  logic                        u_restart;  // train again from the event
  logic                        u_raise;  // first demand hit on a line still in flight
  logic                        depth_short;  // depth wanted that neither budget nor donor had
  logic           [DepthW-1:0] new_depth;
  logic           [DepthW-1:0] new_need;
  logic           [DepthW-1:0] free_d;
  logic           [DepthW-1:0] lrh_depth_new;
  axl_pf_stream_t              upd;  // destination entry after the update

  assign cur = pick(tab_q, u_dest_q);
  assign lrh_depth = pick(tab_q, u_lrh_q).depth;
  assign lrh_need = pick(tab_q, u_lrh_q).need;
  assign lrh_idle = ((idle_i & u_lrh_q) != '0);
  assign lrh_any = (u_lrh_q != '0);
  assign u_alloc = (u_act_q == AXL_PFA_ALLOC);
  assign u_cont = (u_act_q == AXL_PFA_CONT);
  assign u_aggr = (u_evt_q.hint == AXL_PF_AGGRESSIVE);
  assign u_miss = (u_evt_q.kind == AXL_PFE_DEMAND_MISS);
  assign u_idle = ((idle_i & u_dest_q) != '0);

  // Position of the event relative to the demand pointer (SAME only; CONT and ALLOC do not read
  // it). An entry that is not confirmed has stride +1.
  always_comb begin : p_pos
    logic [DistW-1:0] adist;  // |ev_dist|
    ev_dist = {2'b00, u_evt_q.off} - {2'b00, cur.last};
    dir_dist = cur.stride[StrideW-1] ? -ev_dist : ev_dist;
    adist = ev_dist[DistW-1] ? -ev_dist : ev_dist;
    near = (adist != '0) && (32'(adist) <= MaxStride);
  end

  assign u_ahead = !u_alloc && !u_cont && cur.conf && (dir_dist != '0) && !dir_dist[DistW-1];
  assign u_confirm = !u_alloc && !u_cont && !cur.conf && near;
  assign u_far = !u_alloc && !u_cont && !cur.conf && (ev_dist != '0) && !near;
  assign u_back = !u_alloc && !u_cont && cur.conf && u_miss && dir_dist[DistW-1] &&
      (32'(-dir_dist) >= BackWin);
  assign u_restart = u_far || (u_back && u_idle);
  // Later accesses to the same line (merged into the same MSHR) are not ahead and raise nothing,
  // so a stream gains at most one line per line of demand. A stream held back by a missing
  // credit or slot keeps adapting.
  assign u_raise = (u_evt_q.kind == AXL_PFE_INFLIGHT_HIT) && (u_cont || u_ahead);

  axl_pf_depth u_depth (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (u_valid_q),
      .max_depth_i  (max_depth_i),
      .free_i       (free_q),
      .alloc_i      (u_alloc),
      .confirm_i    (u_confirm),
      .raise_i      (u_raise),
      .aggr_i       (u_aggr),
      .dest_valid_i (cur.valid),
      .dest_depth_i (cur.depth),
      .dest_need_i  (cur.need),
      .dest_age_i   (cur.age),
      .donor_any_i  (lrh_any),
      .donor_depth_i(lrh_depth),
      .donor_need_i (lrh_need),
      .donor_idle_i (lrh_idle),
      .depth_o      (new_depth),
      .need_o       (new_need),
      .free_o       (free_d),
      .donor_depth_o(lrh_depth_new),
      .steal_o      (take_steal),
      .short_o      (depth_short)
  );

  // Pointers, stride and confirmation. The prefetch pointer's position counts lines from the
  // first line of the event's page: an ascending pointer that crossed is 64 lines further (128
  // when it also left the page after), a done descending one is below the page. It is kept when
  // it is at or past the line after the event in the stream's direction, so that nothing is
  // issued twice; else it moves to that line. A kept or moved ascending position of 64 or more
  // is placed in the page after (crossed).
  always_comb begin : p_upd
    logic [StrideW-1:0] stride_new;  // stride after the event
    logic [  DistW-1:0] target;  // line after the event's line in the stream
    logic [  DistW-1:0] next_s;  // pointer position relative to the event's page, below 128
    logic               ptr_hi;  // the pointer is in the page after the event's page
    logic               ptr_behind;  // CONT: the pointer is still in the page the demand left
    logic               ptr_past;  // SAME: the pointer left the pages it may issue in
    logic               asc_new;  // the stream ascends after the event
    logic               tgt_out;  // target is outside the event's page
    logic               flip;  // confirmed descending: the first line guessed +1
    logic               keep;  // the prefetch pointer is already at or past target
    stride_new = cur.stride;
    if (u_confirm || (u_ahead && u_miss && near)) stride_new = ev_dist[StrideW-1:0];
    target = step(u_evt_q.off, stride_new);
    asc_new = !stride_new[StrideW-1];
    tgt_out = (target[DistW-1:PageOffW] != '0);
    // A CONT moves the page up by one: a crossed pointer drops by 64 lines. In SAME a done
    // pointer of an entry that is not confirmed is the line after the page (position 64).
    ptr_hi = u_cont ? cur.done : (cur.crossed || cur.done);
    ptr_behind = u_cont && !cur.crossed;
    ptr_past = !u_cont && cur.done && (cur.crossed || cur.stride[StrideW-1]);
    next_s = {1'b0, ptr_hi, cur.next};
    flip = u_confirm && stride_new[StrideW-1];
    keep = !flip && !ptr_behind && (ptr_past || (asc_new ? (signed'(next_s) >= signed'(target)) :
        (signed'(next_s) <= signed'(target))));
    upd = cur;
    upd.depth = new_depth;
    upd.need = new_need;
    if (u_alloc) begin
      // The first miss issues the next line at once; the aggressive hint confirms the stream
      // ascending at once: software declared the access streaming. Only a confirmed stream
      // crosses into the page after.
      upd.valid   = 1'b1;
      upd.conf    = u_aggr;
      upd.crossed = u_aggr && (u_evt_q.off == OffTop);
      upd.done    = !u_aggr && (u_evt_q.off == OffTop);
      upd.page    = u_evt_q.page;
      upd.last    = u_evt_q.off;
      upd.next    = u_evt_q.off + OffOne;
      upd.stride  = StrideOne;
      upd.age     = '0;
      upd.part    = u_evt_q.part;
      upd.hint    = u_evt_q.hint;
    end else if (u_cont || u_confirm || u_ahead) begin
      // CONT: the demand entered the page after the stream's page; it follows without training
      // again and keeps the pointer that crossed before it. The prefetch pointer never moves
      // backwards in the stream's direction, so no line of the stream is issued twice while in
      // flight; it jumps forward when the demand overtook it. A descending stream leaves the
      // line guessed at the first miss behind.
      upd.conf   = 1'b1;
      upd.stride = stride_new;
      upd.last   = u_evt_q.off;
      if (u_cont) upd.page = u_evt_q.page;
      if (keep) begin
        if (u_cont) begin
          upd.crossed = cur.done;
          upd.done    = 1'b0;
        end else if (asc_new) begin
          upd.crossed = cur.crossed || cur.done;
          upd.done    = cur.crossed && cur.done;
        end
      end else begin
        upd.next    = target[PageOffW-1:0];
        upd.crossed = asc_new && tgt_out;
        upd.done    = !asc_new && tgt_out;
      end
    end else if (u_restart) begin
      // Train again from the event. Only an entry without lines in flight moves its prefetch
      // pointer back, so that no line still in flight is issued again.
      upd.conf   = 1'b0;
      upd.stride = StrideOne;
      upd.last   = u_evt_q.off;
      upd.age    = '0;
      upd.need   = MinDepthV;
      if (u_idle) begin
        upd.next    = u_evt_q.off + OffOne;
        upd.crossed = 1'b0;
        upd.done    = (u_evt_q.off == OffTop);
      end
    end
  end

  // =============================================================================================
  // Table registers
  // =============================================================================================
  logic [NumStreams-1:0][DistW-1:0] after_issue;  // line after each entry's next line
  logic [NumStreams-1:0]            issue_out;  // it leaves the page of the next line
  logic [NumStreams-1:0]            issue_cross;  // it crosses into the page after

  // From the table's flops, beside the issue unit's grant, which only selects the result.
  for (genvar s = 0; s < NumStreams; s++) begin : gen_after_issue
    assign after_issue[s] = step(tab_q[s].next, tab_q[s].stride);
    assign issue_out[s] = (after_issue[s][DistW-1:PageOffW] != '0);
    assign issue_cross[s] = issue_out[s] && tab_q[s].conf && !tab_q[s].stride[StrideW-1] &&
        !tab_q[s].crossed;
  end

  always_comb begin : p_tab_d
    tab_d = tab_q;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (!en_i) begin
        tab_d[s].valid = 1'b0;
        tab_d[s].depth = '0;
        tab_d[s].need  = '0;
      end else begin
        if (u_valid_q && u_dest_q[s]) begin
          tab_d[s] = upd;
        end
        if (u_valid_q && u_lrh_q[s]) begin
          tab_d[s].depth = lrh_depth_new;
        end
        // A confirmed ascending stream's pointer goes on into the page after its page once;
        // leaving that page too, or any other stream's page, ends its issue.
        if (issue_i[s]) begin
          tab_d[s].next    = after_issue[s][PageOffW-1:0];
          tab_d[s].crossed = tab_q[s].crossed || issue_cross[s];
          tab_d[s].done    = issue_out[s] && !issue_cross[s];
        end
      end
      // Cycles since the stream's first event, saturating; the update stage restarts it.
      if (tab_d[s].age != AgeMax) tab_d[s].age = tab_d[s].age + 1'b1;
    end
  end

  assign free_next = !en_i ? budget_i : (u_valid_q ? free_d : free_q);

  for (genvar s = 0; s < NumStreams; s++) begin : gen_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
      if (!rst_ni) begin
        valid_q[s]  <= 1'b0;
        conf_q[s]   <= 1'b0;
        crossed_q[s] <= 1'b0;
        done_q[s]   <= 1'b0;
        last_q[s]   <= '0;
        next_q[s]   <= '0;
        stride_q[s] <= StrideOne;
        depth_q[s]  <= '0;
        need_q[s]   <= '0;
        age_q[s]    <= '0;
      end else begin
        valid_q[s]  <= tab_d[s].valid;
        conf_q[s]   <= tab_d[s].conf;
        crossed_q[s] <= tab_d[s].crossed;
        done_q[s]   <= tab_d[s].done;
        last_q[s]   <= tab_d[s].last;
        next_q[s]   <= tab_d[s].next;
        stride_q[s] <= tab_d[s].stride;
        depth_q[s]  <= tab_d[s].depth;
        need_q[s]   <= tab_d[s].need;
        age_q[s]    <= tab_d[s].age;
      end
    end

    // Page, partition and hint change only when U writes the entry.
    always_ff @(posedge clk_i) begin : p_data
      if (u_valid_q && u_dest_q[s]) begin
        page_q[s] <= tab_d[s].page;
        part_q[s] <= tab_d[s].part;
        hint_q[s] <= tab_d[s].hint;
      end
    end

    always_comb begin : p_view
      tab_q[s].valid  = valid_q[s];
      tab_q[s].conf   = conf_q[s];
      tab_q[s].crossed = crossed_q[s];
      tab_q[s].done   = done_q[s];
      tab_q[s].page   = page_q[s];
      tab_q[s].last   = last_q[s];
      tab_q[s].next   = next_q[s];
      tab_q[s].stride = stride_q[s];
      tab_q[s].depth  = depth_q[s];
      tab_q[s].need   = need_q[s];
      tab_q[s].age    = age_q[s];
      tab_q[s].part   = part_q[s];
      tab_q[s].hint   = hint_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_free
    if (!rst_ni) begin
      free_q <= DepthW'(Budget);
    end else begin
      free_q <= free_next;
    end
  end

  // Hold. An entry trained again far from its demand pointer while lines are in flight keeps its
  // prefetch pointer, but those lines may lie anywhere the stream is later confirmed to go: a
  // descending confirmation moves next below the old pointer, onto the lines that were issued
  // ascending (the line after the first miss, kept in flight long by a bank drop and re-issue).
  // Such an entry issues nothing until all its lines are answered (idle_i), so no line of a
  // stream is issued twice while in flight. Only the stream's own new lines wait; its waiting
  // re-issues do not. A new stream in the entry starts without the hold.
  logic [NumStreams-1:0] hold_q;
  logic [NumStreams-1:0] hold_d;

  always_comb begin : p_hold
    for (int unsigned s = 0; s < NumStreams; s++) begin
      hold_d[s] = hold_q[s] && !idle_i[s];
      if (u_valid_q && u_dest_q[s]) begin
        if (u_alloc) begin
          hold_d[s] = 1'b0;
        end else if (u_far && !u_idle) begin
          hold_d[s] = 1'b1;
        end
      end
      if (!en_i) hold_d[s] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hold_q
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o  = hold_q;
  assign table_o = tab_q;
  assign busy_o  = u_valid_q ? (u_dest_q | u_lrh_q) : '0;
  assign alloc_o = (u_valid_q && u_alloc) ? u_dest_q : '0;

  // =============================================================================================
  // Observation points for a passive coverage monitor
  // =============================================================================================
  logic obs_alloc;  // new stream
  logic obs_replace;  // new stream in the place of a valid one
  logic obs_confirm;  // stream confirmed
  logic obs_conf_up;  // confirmed ascending with stride 1
  logic obs_conf_down;  // confirmed descending
  logic obs_conf_stride;  // confirmed with a stride other than +-1
  logic obs_cont;  // stream followed into the next page
  logic obs_cont_crossed;  // followed, its prefetch pointer already in that page
  logic obs_cross;  // a prefetch pointer crossed into the page after its stream's page
  logic obs_retrain;  // stream trained again behind its pointer
  logic obs_depth_up;  // depth raised by an in-flight hit
  logic obs_steal;  // depth taken from the least recently hit stream
  logic obs_short;  // depth wanted but neither budget nor donor had it
  logic obs_hold;  // event held in M for one cycle

  assign obs_alloc = u_valid_q && u_alloc;
  assign obs_replace = obs_alloc && cur.valid;
  assign obs_confirm = u_valid_q && !cur.conf && upd.conf && !u_alloc;
  assign obs_conf_up = obs_confirm && (upd.stride == StrideOne);
  assign obs_conf_down = obs_confirm && upd.stride[StrideW-1];
  assign obs_conf_stride = obs_confirm && (upd.stride != StrideOne) && (upd.stride != -StrideOne);
  assign obs_cont = u_valid_q && u_cont;
  assign obs_cont_crossed = obs_cont && cur.crossed;
  assign obs_cross = ((issue_i & issue_cross) != '0);
  assign obs_retrain = u_valid_q && !u_alloc && !u_cont && cur.conf && !upd.conf;
  assign obs_depth_up = u_valid_q && u_raise && (upd.depth > cur.depth);
  assign obs_steal = u_valid_q && take_steal;
  assign obs_short = u_valid_q && depth_short;
  assign obs_hold = en_i && evt_valid_i && m_hold;

  // =============================================================================================
  // Assertions
  // =============================================================================================
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_budget, Cfg.PfBudget >= Cfg.NumStreams * MinDepth,
                  "PfBudget must give every stream MinDepth lines")
  `AXL_ELAB_CHECK(gen_chk_depth_w, (1 << DepthW) > Budget, "DepthW too narrow for PfBudget")
  `AXL_ELAB_CHECK(gen_chk_stride, (1 << (StrideW - 1)) > MaxStride, "StrideW too narrow")
  `AXL_ELAB_CHECK(gen_chk_dist, (1 << (DistW - 1)) >= PageLines + MaxStride, "DistW too narrow")

`ifndef AXL_ASSERT_OFF
  logic [          31:0] depth_total;  // free budget plus every valid entry's depth
  logic                  pages_unique;  // no two valid entries hold one page
  logic                  entries_ok;  // pointer and depth bounds of every valid entry
  logic [NumStreams-1:0] written_q;  // entries U wrote in the cycle before (own copy)

  // The issue unit's I1 result of an entry is one cycle old: an entry that U writes now (the two
  // writes would meet at the edge) or wrote in the cycle before (I1 read it before the write)
  // must not issue. Checked here against this unit's own record of its writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_written
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      written_q <= busy_o;
    end
  end

  always_comb begin : p_chk
    depth_total  = 32'(free_q);
    pages_unique = 1'b1;
    entries_ok   = 1'b1;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (tab_q[s].valid) begin
        depth_total = depth_total + 32'(tab_q[s].depth);
        entries_ok = entries_ok && (32'(tab_q[s].depth) <= MaxDepth) &&
            (tab_q[s].need >= MinDepthV) && (tab_q[s].need <= max_depth_i) &&
            (tab_q[s].depth <= max_depth_i) && (tab_q[s].stride != '0) &&
            (signed'(tab_q[s].stride) <= signed'(StrideMax)) &&
            (signed'(tab_q[s].stride) >= signed'(-StrideMax));
        // A confirmed stream's prefetch pointer is ahead of its demand pointer, across the page
        // boundary when it crossed. Only a confirmed ascending stream crosses, and its pointer
        // crosses before it ends.
        if (tab_q[s].conf && !tab_q[s].done) begin
          entries_ok = entries_ok && (tab_q[s].stride[StrideW-1] ? (tab_q[s].next < tab_q[s].last)
              : ({tab_q[s].crossed, tab_q[s].next} > {1'b0, tab_q[s].last}));
        end
        if (tab_q[s].crossed) begin
          entries_ok = entries_ok && tab_q[s].conf && !tab_q[s].stride[StrideW-1];
        end
        if (tab_q[s].conf && !tab_q[s].stride[StrideW-1] && tab_q[s].done) begin
          entries_ok = entries_ok && tab_q[s].crossed;
        end
      end
      if (tab_q[s].valid && !use_i[s] && en_i) entries_ok = 1'b0;
      for (int unsigned t = s + 1; t < NumStreams; t++) begin
        if (tab_q[s].valid && tab_q[t].valid && (tab_q[s].page == tab_q[t].page)) begin
          pages_unique = 1'b0;
        end
      end
    end
  end
`endif

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT(a_budget_kept, en_i |-> (depth_total == 32'(budget_i)))
  `AXL_ASSERT(a_pages_unique, pages_unique)
  `AXL_ASSERT(a_entries_ok, en_i |-> entries_ok)
  `AXL_ASSERT_ONEHOT0(a_same_onehot, same_vec)
  `AXL_ASSERT_ONEHOT0(a_cont_onehot, cont_vec)
  `AXL_ASSERT_ONEHOT0(a_dest_onehot, m_dest)
  `AXL_ASSERT(a_dest_exists, m_take && m_has_act |-> (m_dest != '0))
  `AXL_ASSERT(a_u_dest_onehot, u_valid_q |-> $onehot(u_dest_q))
  `AXL_ASSERT_ONEHOT0(a_u_lrh_onehot, u_valid_q ? u_lrh_q : '0)
  `AXL_ASSERT_NEVER(a_lrh_is_dest, u_valid_q && ((u_lrh_q & u_dest_q) != '0))
  `AXL_ASSERT(a_depth_in_range, u_valid_q && !u_alloc |-> (cur.depth <= max_depth_i))
  `AXL_ASSERT_ONEHOT0(a_issue_onehot, issue_i)
  `AXL_ASSERT_NEVER(a_issue_busy, (issue_i & (busy_o | written_q)) != '0)
  `AXL_ASSERT_NEVER(a_issue_held, (issue_i & hold_q) != '0)
  `AXL_ASSERT_NEVER(a_issue_invalid, (issue_i & ~(valid_q & ~done_q)) != '0)
  `AXL_ASSERT(a_evt_stable,
              evt_valid_i && !evt_ready_o && en_i |=> !en_i || (evt_valid_i && $stable(evt_i)))
  `AXL_ASSERT_KNOWN(a_known_busy, busy_o)
  `AXL_ASSERT_KNOWN(a_known_valid, valid_q)
  `AXL_ASSERT_KNOWN(a_known_hold, hold_o)
  /* verilator lint_on SYNCASYNCNET */

`ifndef AXL_ASSERT_OFF
  c_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_alloc);
  c_replace :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_replace);
  c_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_confirm);
  c_conf_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_conf_up);
  c_conf_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_conf_down);
  c_conf_stride :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_conf_stride);
  c_cont :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_cont);
  c_cont_crossed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_cont_crossed);
  c_cross :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_cross);
  c_retrain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_retrain);
  c_depth_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_depth_up);
  c_steal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_steal);
  c_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_short);
  c_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_hold);
`endif

endmodule
