// Body of the stream prefetcher unit testbench, shared by the per-configuration tops
// tb_axl_pf_gw, tb_axl_pf_ctl and tb_axl_pf_smoke. doc/pf.rst is the specification it checks
// (with the bank hash of doc/architecture.rst for the credits).
//
// Bank side: the testbench drives each bank's training events (one per bank per cycle) and
// free MSHR count, and answers every prefetch after a set latency, or holds the answers (all, or
// all but chosen lines), and answers chosen lines (or every line) with rsp.pf_drop = 1.
// Register values in use are modelled as the specification registers them ("Register values in
// use"): the scratchpad window in use takes a new spm_base one cycle after it is driven, and
// only at the end of a cycle in which req_valid_o is low (the request spill register empty);
// pf_part_enable is judged as it was two cycles before a request that entered the spill register
// in the cycle before it is seen.
// Checks on every cycle: request fields (op, src, tag below the budget in use, line address
// with offset zero, alloc, qos zero, part and hint of the event that trained the stream, every
// other field zero); req_o stable and req_valid_o held until taken; a tag is not issued while
// in flight, except the re-issue of a dropped line under its tag (another line only after the
// slot may have been released: blocked by the window or a partition, or the unit off); no line
// twice in flight; no line issued again in its slot after the answer to its last re-issue
// (MaxReissue) dropped it; busy slots (in flight for an entry, or waiting) never above the budget
// in use; per bank, prefetches outstanding never above NumMshr - pf_mshr_reserve, and none issued
// to a bank whose free count has been at or below the reserve for LowLat cycles; no request into
// the scratchpad window in use; no request of a partition whose pf_part_enable bit is clear, and
// none while pf_enable has been low for OffLat cycles; no request outside the pages of the events
// sent and the page after each (no wrap past the top of the address space); pmu_pf_issued_o (a
// strobe from a flop) high in every cycle after a request handshake and in no other cycle, low
// in reset and in the first cycle after it, and as many strobes as handshakes at the end.
// Directed checks (exact sets of lines): first-miss training, start depth from the observed gap
// (three gaps), ascending, descending and strided streams, the page end (a confirmed ascending
// stream runs ahead into the page after), a stream whose demand runs across two page
// boundaries, the scratchpad window, pf_enable, pf_part_enable and the hint NONE, the slot
// budget with held answers, the per-bank credits and the free-count rule, the re-issue of a
// dropped line, the depth raise of an in-flight hit (once per line), the bound of re-issues of a
// line dropped every time (then its slot free, the line abandoned), no re-issue for a partition
// disabled while the slot waits or is in flight, the release of a waiting slot whose line a new
// window covers (and its time), the release of every waiting slot at a change of pf_budget,
// pf_max_depth or pf_streams, no request into a new window from the cycle the specification
// gives (with and without backpressure), and no stream past the top page.
module tb_axl_pf_body #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration under test
    parameter string CfgName = "gateway"  // name printed in the log
);

  import axl_pkg::*;

  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned PfBudget = Cfg.PfBudget;
  localparam int unsigned SelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned PageLines = 64;  // 4 KiB page
  localparam int unsigned MaxDepth = (PfBudget < 32) ? PfBudget : 32;  // with pf_max_depth 32
  localparam int unsigned PfLat = 160;  // start-depth latency constant
  localparam int unsigned WinW = $clog2(Cfg.CacheBytes);  // scratchpad window alignment
  localparam int unsigned WinLines = 1 << (WinW - OffW);  // lines of the window
  localparam int unsigned IssueLat = 12;  // cycles: event on evt_valid_i to its first request
  localparam int unsigned Settle = 150;  // cycles after which a directed set is complete
  localparam int unsigned MaxErrors = 100;
  localparam int unsigned CaseErrors = 10;  // errors printed per case (all are counted)
  localparam int unsigned FreeW = MshrIdxW + 1;  // width of a free MSHR count
  localparam int unsigned LowLat = 4;  // cycles for a free count to stop issues to its bank
  localparam int unsigned MaxReissue = 3;  // re-issues of one line (pf.rst, "Dropped prefetches")
  // Cycles after a cycle in which the unit is off (pf_enable low, or a change of pf_budget,
  // pf_max_depth or pf_streams) during which an answer may still reach a slot before it is
  // detached: such an answer with pf_drop may leave the slot waiting (then released) or free it.
  localparam int unsigned OffLat = 4;
  // A request is fresh when it entered the spill register in the cycle before the port shows it
  // (req_ready_i high in the two cycles before). It was chosen with the register values of two
  // cycles before: pf_part_enable registered once ("Register values in use"), and the cycle after
  // a change blocked (cfg_new_q). With pf_enable low for OffLat cycles, no request at all.
  // Window in use after a change of spm_base in cycle c, with req_ready_i always high: the
  // request at the port in cycle c + 1 may be the last one chosen under the old window; from
  // c + 2 on none is in the new one (spm_in_q in c + 1, no request enters while it differs from
  // spm_q, the window in use moves with the spill register empty, spm_new_q blocks the cycle
  // after it).
  localparam int unsigned WinLat = 2;
  // A dropped line's waiting slot that the window in use covers is released: the answer marks
  // the slot waiting one cycle after it arrives, slot_blk_q is registered, the release takes a
  // cycle without an answer, I2 gives the free slot to a waiting stream and the request leaves
  // the spill register's flop a cycle later: five cycles, bound 8 from the answer to that
  // stream's request (the specification gives these stages, not a cycle count).
  localparam int unsigned RelLat = 8;
  localparam int unsigned SmallB = 3;  // budget of the slot cases (within every bank's credits)
  localparam time HalfPeriod = 5;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [AddrW-1:WinW] win_t;

  typedef struct {
    line_t       line;
    int unsigned bank;
    int unsigned part;
    longint      t;
    longint      due;   // answer cycle (HOLD: never, until released)
    bit          det;   // issued while or just before the unit was off: detached
  } fl_t;

  logic                                     clk;
  logic                                     rst_n;
  axl_csr_t                                 csr;
  logic          [NumBanks-1:0]             evt_valid;
  axl_pf_event_t [NumBanks-1:0]             evt;
  logic          [NumBanks-1:0][MshrIdxW:0] mshr_free;
  logic                                     req_valid;
  logic                                     req_ready;
  axl_req_t                                 req;
  logic                                     rsp_valid;
  logic                                     rsp_ready;
  axl_rsp_t                                 rsp;
  logic                                     pmu_issued;

  axl_pf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_mode_i    (1'b0),
      .csr_i          (csr),
      .evt_valid_i    (evt_valid),
      .evt_i          (evt),
      .mshr_free_i    (mshr_free),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req),
      .rsp_valid_i    (rsp_valid),
      .rsp_ready_o    (rsp_ready),
      .rsp_i          (rsp),
      .pmu_pf_issued_o(pmu_issued)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  longint cycle;
  int unsigned errors;
  string cur_case;
  int unsigned case_err[string];
  string case_order[$];

  // Bank side
  fl_t fl[int unsigned];  // in flight, by tag
  bit wait_reissue[int unsigned];  // tag answered with pf_drop, line kept for its re-issue
  line_t drop_line[int unsigned];
  int unsigned wait_part[int unsigned];
  bit wait_rel[int unsigned];  // the waiting slot may have been released since
  int unsigned try_cnt[int unsigned];  // re-issues of the slot's line since its new issue
  line_t aband_line[int unsigned];  // line the slot abandoned after its last re-issue
  int unsigned out_k[NumBanks];  // prefetches outstanding per bank
  int unsigned low_cnt[NumBanks];  // cycles the free count has been at or below the reserve
  bit hold;  // answers held until hold is cleared (except the lines in rel_line)
  bit rel_line[line_t];  // lines answered even while hold is set
  int unsigned ans_lat;
  int unsigned drop_left[line_t];  // answers with pf_drop still to give to requests of a line
  bit drop_every;  // every answer has pf_drop
  int unsigned drops_of[line_t];  // answers with pf_drop given, per line
  longint drop_cyc[line_t];  // cycle of the latest answer with pf_drop, per line
  int unsigned n_drop_ans;
  int unsigned n_abandon;
  int unsigned n_reissue;
  int unsigned max_busy;
  int unsigned max_out[NumBanks];
  line_t issued[$];  // lines issued since mark()
  int unsigned issued_tag[$];
  longint issued_cyc[$];
  int unsigned issued_part[$];
  longint n_req;
  longint n_pmu;
  // A request handshake in the cycle before (pf.rst: pmu_pf_issued_o is high in the cycle after
  // each handshake, from a flop). Cleared in reset, so that the first cycle after reset expects
  // no strobe.
  bit hs_prev;
  // Part and hint of the events sent, per page (line address >> 6): a prefetch is in one of
  // these pages or in the page after one, with that page's part and hint.
  logic [2:0] exp_part[line_t];
  axl_pf_hint_e exp_hint[line_t];

  // Request stability and backpressure
  bit req_hold;
  axl_req_t req_prev;
  bit rdy_rand;  // req_ready_i random instead of always high
  bit trace;  // +trace: every request, answer and register change in the log
  bit rdy_h1;  // req_ready_i in the cycle before
  bit rdy_h2;  // and two cycles before

  // Register values in use (pf.rst, "Register values in use"); reset clears them.
  win_t spm_in_m;  // spm_base window bits registered
  win_t spm_q_m;  // window in use
  logic [AddrW-1:0] spm_prev;
  longint spm_chg;  // cycle in which csr.spm_base last took a new value
  longint spm_use;  // cycle after which the window in use last took a new value
  longint pe_chg;  // cycle in which csr.pf_part_enable last took a new value
  logic [MaxParts-1:0] pe_h1;  // pf_part_enable in the cycle before
  logic [MaxParts-1:0] pe_h2;  // two cycles before
  int unsigned en_low;  // cycles before this one with pf_enable low, in a row
  logic [6:0] bud_prev;
  logic [6:0] mdep_prev;
  logic [4:0] str_prev;
  longint off_until;  // the unit off, or an answer still ambiguous, up to this cycle
  int unsigned b_h[3];  // budget in use in the three cycles before

  // Event queue per bank
  axl_pf_event_t evq[NumBanks][$];

  function automatic void fail(string msg);
    errors++;
    if (!case_err.exists(cur_case)) case_err[cur_case] = 0;
    case_err[cur_case]++;
    if (case_err[cur_case] <= CaseErrors)
      $display("ERROR: cycle %0d: [%s] %s", cycle, cur_case, msg);
    else if (case_err[cur_case] == CaseErrors + 1) $display("ERROR: [%s] more errors", cur_case);
    if (errors >= MaxErrors) begin
      summary();
      $display("TEST FAILED: %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  function automatic void begin_case(string name);
    cur_case = name;
    case_order.push_back(name);
    $display("case %s: cycle %0d", name, cycle);
  endfunction

  function automatic void summary();
    foreach (case_order[i]) begin
      string n;
      n = case_order[i];
      $display("case %s: %s", n, case_err.exists(n) ? $sformatf("FAIL (%0d errors)", case_err[n])
               : "pass");
    end
  endfunction

  // Bank of a line: the crossbar hash (architecture, "Address map"): bank-select bit i is line
  // bit i XOR the parity of line[SelW+31:SelW] under hash_mask[i].
  function automatic int unsigned bank_of(line_t l);
    logic [BankW-1:0] b;
    logic [31:0] hi;
    b  = '0;
    hi = l[SelW+:32];
    /* verilator lint_off UNSIGNED */
    for (int unsigned i = 0; i < SelW; i++) b[i] = l[i] ^ (^(hi & csr.hash_mask[i]));
    /* verilator lint_on UNSIGNED */
    return 32'(b);
  endfunction

  function automatic int unsigned budget_of(logic [6:0] v);
    int unsigned b;
    b = (32'(v) < PfBudget) ? 32'(v) : PfBudget;
    return (b == 0) ? 1 : b;
  endfunction

  function automatic int unsigned budget_in_use();
    return budget_of(csr.pf_budget);
  endfunction

  // Window of the register as it is now (for drawing pages and for the directed cases).
  function automatic bit in_window(line_t l);
    logic [AddrW-1:0] a;
    a = {l, 6'd0};
    return a[AddrW-1:WinW] == csr.spm_base[AddrW-1:WinW];
  endfunction

  // Window in use (the model of spm_q).
  function automatic bit in_window_q(line_t l);
    logic [AddrW-1:0] a;
    a = {l, 6'd0};
    return a[AddrW-1:WinW] == spm_q_m;
  endfunction

  // Line 0 of the window that holds line `l`.
  function automatic line_t window_of(line_t l);
    return l & ~(line_t'(WinLines) - line_t'(1));
  endfunction

  // Start depth of a stream confirmed `gap` cycles after its first event.
  function automatic int unsigned want_of(int unsigned gap);
    int unsigned w;
    w = 1 + PfLat / ((gap == 0) ? 1 : gap);
    return (w < MaxDepth) ? w : MaxDepth;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Per-cycle model and checks (after the inputs of the cycle have settled)
  // -------------------------------------------------------------------------------------------
  function automatic void check_req();
    axl_req_t e;
    int unsigned tag;
    int unsigned bmax;
    line_t l;
    line_t pg;
    bit fresh;
    bit known;
    l = req.addr[AddrW-1:OffW];
    tag = 32'(req.tag);
    e = '0;
    e.op = AXL_OP_PREFETCH;
    e.addr = {l, 6'd0};
    e.src = AXL_SRC_PF;
    e.tag = req.tag;
    e.part = req.part;
    e.pf_hint = req.pf_hint;
    e.alloc = 1'b1;
    if (req !== e) fail($sformatf("prefetch request fields: %p", req));
    // A request chosen just before a change of pf_budget may carry a tag of the old budget.
    bmax = budget_in_use();
    foreach (b_h[i]) if (b_h[i] > bmax) bmax = b_h[i];
    if (tag >= bmax) begin
      fail($sformatf("tag %0d at or above the budget in use %0d", tag, bmax));
    end
    if (in_window_q(l)) begin
      fail($sformatf("prefetch of line %h in the scratchpad window in use (%h)", l, spm_q_m));
    end
    fresh = rdy_h1 && rdy_h2;
    if (fresh && !pe_h2[req.part]) begin
      fail($sformatf(
           "prefetch of line %h of partition %0d, whose pf_part_enable bit is clear", l, req.part));
    end
    if (fresh && en_low >= OffLat) begin
      fail($sformatf("prefetch of line %h with pf_enable low for %0d cycles", l, en_low));
    end
    if (fl.exists(tag)) fail($sformatf("tag %0d issued while in flight", tag));
    foreach (fl[t]) if (fl[t].line == l) fail($sformatf("line %h requested twice in flight", l));
    // Page rule (pf.rst, "Page and window rule"): a stream prefetches in its own page and, a
    // confirmed ascending one, in the page after; its page is that of an event it trained on.
    // Page 0 has no page before it: the top page continues into no page.
    known = 1'b1;
    if (exp_part.exists(l >> 6)) pg = l >> 6;
    else if ((l >> 6) != 0) pg = (l >> 6) - 1;
    else known = 1'b0;
    if (!known || !exp_part.exists(pg)) begin
      fail($sformatf("line %h: neither its page nor the page before had a training event", l));
    end else if (req.part != exp_part[pg] || req.pf_hint != exp_hint[pg]) begin
      fail($sformatf(
           "line %h: part %0d hint %s, the stream's are %0d %s",
           l,
           req.part,
           req.pf_hint.name(),
           exp_part[pg],
           exp_hint[pg].name()
           ));
    end
  endfunction

  function automatic void on_req();
    fl_t f;
    int unsigned tag;
    int unsigned k;
    int unsigned busy;
    bit reissue;
    check_req();
    tag = 32'(req.tag);
    f.line = req.addr[AddrW-1:OffW];
    k = bank_of(f.line);
    f.bank = k;
    f.part = 32'(req.part);
    f.t = cycle;
    f.due = cycle + longint'(ans_lat);
    f.det = cycle <= off_until;
    reissue = 1'b0;
    if (wait_reissue.exists(tag)) begin
      if (drop_line[tag] == f.line) begin
        reissue = 1'b1;
        n_reissue++;
        try_cnt[tag]++;
        if (try_cnt[tag] > MaxReissue) begin
          fail($sformatf(
               "line %h re-issued %0d times in slot %0d, bound %0d",
               f.line,
               try_cnt[tag],
               tag,
               MaxReissue
               ));
        end
      end else if (!wait_rel[tag]) begin
        fail($sformatf(
             "tag %0d re-issued with line %h, its dropped line was %h", tag, f.line, drop_line[tag]
             ));
      end
      wait_reissue.delete(tag);
      drop_line.delete(tag);
      wait_part.delete(tag);
      wait_rel.delete(tag);
    end
    if (!reissue) begin
      try_cnt[tag] = 0;
      if (aband_line.exists(tag) && aband_line[tag] == f.line) begin
        fail($sformatf(
             "line %h issued again in slot %0d after the answer to its last re-issue dropped it",
             f.line,
             tag
             ));
      end
    end
    aband_line.delete(tag);
    if (out_k[k] + 1 > NumMshr - 32'(csr.pf_mshr_reserve)) begin
      fail($sformatf(
           "bank %0d: %0d prefetches outstanding, credits NumMshr - reserve = %0d",
           k,
           out_k[k] + 1,
           NumMshr - 32'(csr.pf_mshr_reserve)
           ));
    end
    if (low_cnt[k] >= LowLat) begin
      fail($sformatf(
           "prefetch to bank %0d whose free count %0d is at or below the reserve %0d",
           k,
           mshr_free[k],
           csr.pf_mshr_reserve
           ));
    end
    out_k[k]++;
    if (out_k[k] > max_out[k]) max_out[k] = out_k[k];
    fl[tag] = f;
    busy = 0;
    foreach (fl[t]) if (!fl[t].det) busy++;
    foreach (wait_reissue[t]) if (!wait_rel[t]) busy++;
    if (busy > budget_in_use()) begin
      fail($sformatf("%0d slots busy, budget in use %0d", busy, budget_in_use()));
    end
    if (busy > max_busy) max_busy = busy;
    issued.push_back(f.line);
    issued_tag.push_back(tag);
    issued_cyc.push_back(cycle);
    issued_part.push_back(f.part);
    n_req++;
  endfunction

  function automatic void on_rsp();
    int unsigned tag;
    fl_t f;
    tag = 32'(rsp.tag);
    if (!fl.exists(tag)) begin
      fail($sformatf("answer to slot %0d, which has nothing in flight", tag));
      return;
    end
    f = fl[tag];
    out_k[f.bank]--;
    if (rsp.pf_drop) begin
      n_drop_ans++;
      if (!drops_of.exists(f.line)) drops_of[f.line] = 0;
      drops_of[f.line]++;
      drop_cyc[f.line] = cycle;
      if (f.det && cycle > off_until) begin
        // Detached: the answer frees the slot whatever pf_drop says.
      end else if (!f.det && try_cnt[tag] >= MaxReissue) begin
        n_abandon++;
        aband_line[tag] = f.line;
      end else begin
        wait_reissue[tag] = 1'b1;
        drop_line[tag] = f.line;
        wait_part[tag] = f.part;
        wait_rel[tag] = f.det;
      end
    end
    fl.delete(tag);
  endfunction

  function automatic void observe();
    bit off_now;
    if ($isunknown({req_valid, rsp_ready, pmu_issued})) fail("a valid, ready or strobe is X");
    if (rsp_ready !== 1'b1) fail("rsp_ready_o low");
    if (pmu_issued !== hs_prev) begin
      fail($sformatf(
           "pmu_pf_issued_o %0d, request handshake in the cycle before %0d (in this cycle %0d)",
           pmu_issued,
           hs_prev,
           req_valid && req_ready
           ));
    end
    if (pmu_issued === 1'b1) n_pmu++;
    hs_prev = req_valid && req_ready;
    // Off cycles: every slot in flight is detached, every waiting one released.
    off_now = !csr.pf_enable || csr.pf_budget != bud_prev || csr.pf_max_depth != mdep_prev ||
        csr.pf_streams != str_prev;
    if (off_now) begin
      off_until = cycle + longint'(OffLat);
      foreach (fl[t]) fl[t].det = 1'b1;
      foreach (wait_reissue[t]) wait_rel[t] = 1'b1;
    end
    if (csr.spm_base != spm_prev) spm_chg = cycle;
    if (csr.pf_part_enable != pe_h1) pe_chg = cycle;
    if (trace && csr.spm_base != spm_prev) $display("cycle %0d: spm_base %h", cycle, csr.spm_base);
    if (trace && req_valid && req_ready) begin
      $display("cycle %0d: request tag %0d line %h part %0d", cycle, req.tag,
               req.addr[AddrW-1:OffW], req.part);
    end
    if (trace && rsp_valid) begin
      $display("cycle %0d: answer tag %0d pf_drop %0d", cycle, rsp.tag, rsp.pf_drop);
    end
    if (req_hold && (!req_valid || req !== req_prev)) fail("request changed before it was taken");
    if (req_valid && req_ready) on_req();
    req_hold = req_valid && !req_ready;
    req_prev = req;
    if (rsp_valid) on_rsp();
    // A waiting slot whose line is in the window in use, or whose partition is disabled, is
    // released (pf.rst, "Dropped prefetches").
    foreach (wait_reissue[t]) begin
      if (in_window_q(drop_line[t]) || !pe_h1[wait_part[t]]) wait_rel[t] = 1'b1;
    end
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (32'(mshr_free[k]) <= 32'(csr.pf_mshr_reserve)) low_cnt[k]++;
      else low_cnt[k] = 0;
    end
    // Registers of the model at the clock edge that ends this cycle.
    if (!req_valid && spm_q_m != spm_in_m) begin
      spm_q_m = spm_in_m;
      spm_use = cycle;
    end
    spm_in_m = csr.spm_base[AddrW-1:WinW];
    spm_prev = csr.spm_base;
    pe_h2 = pe_h1;
    pe_h1 = csr.pf_part_enable;
    en_low = csr.pf_enable ? 0 : en_low + 1;
    bud_prev = csr.pf_budget;
    mdep_prev = csr.pf_max_depth;
    str_prev = csr.pf_streams;
    b_h[2] = b_h[1];
    b_h[1] = b_h[0];
    b_h[0] = budget_in_use();
    rdy_h2 = rdy_h1;
    rdy_h1 = req_ready;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Driving, on the falling edge
  // -------------------------------------------------------------------------------------------
  function automatic void drive();
    int unsigned due[$];
    line_t l;
    bit drop;
    evt_valid = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (evq[k].size() > 0) begin
        evt_valid[k] = 1'b1;
        evt[k] = evq[k].pop_front();
      end
    end
    rsp_valid = 1'b0;
    rsp = '0;
    foreach (fl[t]) begin
      if (fl[t].due <= cycle && (!hold || rel_line.exists(fl[t].line))) due.push_back(t);
    end
    if (due.size() > 0) begin
      l = fl[due[0]].line;
      drop = drop_every || (drop_left.exists(l) && drop_left[l] > 0);
      if (drop_left.exists(l) && drop_left[l] > 0) drop_left[l]--;
      rsp_valid = 1'b1;
      rsp.src = AXL_SRC_PF;
      rsp.op = AXL_OP_PREFETCH;
      rsp.tag = ReqTagW'(due[0]);
      rsp.resp = AXL_RESP_OKAY;
      rsp.pf_drop = drop;
    end
    req_ready = rdy_rand ? 1'($urandom_range(1, 0)) : 1'b1;
  endfunction

  function automatic void model_reset();
    spm_in_m = '0;
    spm_q_m = '0;
    spm_prev = csr.spm_base;
    pe_h1 = '0;
    pe_h2 = '0;
    en_low = 0;
    bud_prev = csr.pf_budget;
    mdep_prev = csr.pf_max_depth;
    str_prev = csr.pf_streams;
    foreach (b_h[i]) b_h[i] = PfBudget;
    rdy_h1 = 1'b0;
    rdy_h2 = 1'b0;
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      // In reset the strobe's flop is cleared and no handshake counts: no strobe in reset, nor
      // in the cycle of its release (rst_n rises two time units after this falling edge, and
      // the flop holds its reset value until the next rising edge). req_ready stays low until
      // the first drive(), so that rising edge sees no handshake: no strobe in the first
      // cycle observed below either.
      if (!rst_n) begin
        #2;
        if (pmu_issued !== 1'b0) fail($sformatf("pmu_pf_issued_o %b in reset", pmu_issued));
        hs_prev = 1'b0;
        model_reset();
        continue;
      end
      drive();
      #2;
      observe();
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // One training event of line `l`, from the bank of the line.
  task automatic event_of(line_t l, axl_pf_event_e kind, logic [2:0] part = 3'd0,
                          axl_pf_hint_e hint = AXL_PF_NORMAL);
    axl_pf_event_t e;
    e.kind = kind;
    e.line = l;
    e.part = part;
    e.pf_hint = hint;
    evq[bank_of(l)].push_back(e);
    exp_part[l>>6] = part;
    exp_hint[l>>6] = (hint == AXL_PF_RSVD) ? AXL_PF_NORMAL : hint;
  endtask

  // Empties the unit: answers everything, then clears the table with pf_enable low.
  task automatic clear_table();
    hold = 1'b0;
    drop_every = 1'b0;
    drop_left.delete();
    rel_line.delete();
    while (fl.num() > 0) @(posedge clk);
    @(negedge clk);
    csr.pf_enable = 1'b0;
    wait_cycles(4 + budget_in_use());
    while (fl.num() > 0) @(posedge clk);
    wait_reissue.delete();
    drop_line.delete();
    wait_part.delete();
    wait_rel.delete();
    aband_line.delete();
    @(negedge clk);
    csr.pf_enable = 1'b1;
    wait_cycles(4);
    mark();
  endtask

  task automatic mark();
    issued.delete();
    issued_tag.delete();
    issued_cyc.delete();
    issued_part.delete();
  endtask

  // Times line `l` was issued since mark().
  function automatic int unsigned count_of(line_t l);
    int unsigned n;
    n = 0;
    foreach (issued[i]) if (issued[i] == l) n++;
    return n;
  endfunction

  function automatic int unsigned drops_at(line_t l);
    return drops_of.exists(l) ? drops_of[l] : 0;
  endfunction

  // Offsets of the lines issued since mark(), from line 0 of page `p`.
  function automatic string issued_str(line_t p);
    string s;
    s = "";
    foreach (issued[i]) s = {s, $sformatf(" %0d", pos_of(issued[i], p))};
    return s;
  endfunction

  // Position of line `l` in lines from line 0 of page `p` (64 to 127: the page after).
  function automatic longint pos_of(line_t l, line_t p);
    return longint'(l) - longint'(p);
  endfunction

  // The lines issued since mark() are exactly the lines at positions `offs` from line 0 of page
  // `p` (as a set, each once; 64 and above are lines of the pages after `p`).
  function automatic void expect_lines(string what, line_t p, int offs[$]);
    bit seen[longint];
    string got;
    got = "";
    foreach (issued[i]) got = {got, $sformatf(" %0d", pos_of(issued[i], p))};
    if (unsigned'(issued.size()) != unsigned'(offs.size())) begin
      fail($sformatf(
           "%s: %0d lines issued (offsets%s), expected %0d", what, issued.size(), got, offs.size()
           ));
      return;
    end
    foreach (offs[i]) seen[longint'(offs[i])] = 1'b1;
    foreach (issued[i]) begin
      if (!seen.exists(pos_of(issued[i], p))) begin
        fail($sformatf("%s: line %h issued (offsets%s)", what, issued[i], got));
        return;
      end
      seen.delete(pos_of(issued[i], p));
    end
  endfunction

  function automatic void range_offs(int lo, int hi, int step, ref int offs[$]);
    if (step > 0) for (int o = lo; o <= hi; o += step) offs.push_back(o);
    else for (int o = lo; o >= hi; o += step) offs.push_back(o);
  endfunction

  int unsigned page_ctr;

  // A fresh page (line address of its line 0), outside the scratchpad window.
  function automatic line_t new_page();
    line_t p;
    do begin
      page_ctr++;
      p = line_t'(page_ctr) << 6;
      p = p | (line_t'($urandom()) << 20);
    end while (in_window(
        p
    ));
    return p;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Directed checks
  // -------------------------------------------------------------------------------------------
  // First miss: the next line at once, nothing more without a second event.
  task automatic d_first_miss();
    line_t p;
    int offs[$];
    longint t0;
    clear_table();
    p = new_page();
    mark();
    t0 = cycle;
    event_of(p | 10, AXL_PFE_DEMAND_MISS);
    while (issued.size() == 0 && cycle - t0 < 64) @(posedge clk);
    if (cycle - t0 > IssueLat) begin
      fail($sformatf(
           "first miss: its next line issued %0d cycles after the event, bound %0d",
           cycle - t0,
           IssueLat
           ));
    end
    wait_cycles(Settle);
    offs.push_back(11);
    expect_lines("first miss", p, offs);
    // The page's last line: a stream that is not confirmed issues only in its own page.
    clear_table();
    p = new_page();
    mark();
    event_of(p | 63, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    offs.delete();
    expect_lines("first miss on the last line of a page", p, offs);
  endtask

  // A stream confirmed by a second event at distance `d` from a first miss at `off0`, `gap`
  // cycles later: the start depth want_of(gap) lines of run-ahead.
  task automatic d_stream(string what, int off0, int d, int unsigned gap);
    line_t p;
    int offs[$];
    int unsigned want;
    int last;
    int nxt;
    clear_table();
    p = new_page();
    mark();
    event_of(p | line_t'(off0), AXL_PFE_DEMAND_MISS);
    wait_cycles(gap);
    // A demand hit on the prefetched line (or a miss elsewhere) confirms the stream.
    event_of(p | line_t'(off0 + d), (d == 1) ? AXL_PFE_PF_HIT : AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    want = want_of(gap);
    last = off0 + d;
    // The first miss issued off0 + 1; the stream issues from last + d (or further) while
    // (next - last) * sign(d) <= depth * |d|: a descending stream inside its page, an
    // ascending one (confirmed) also in the page after (pf.rst, "Page and window rule").
    offs.push_back(off0 + 1);
    nxt = last + d;
    if (d == 1) nxt = (off0 + 2 > nxt) ? off0 + 2 : nxt;
    while ((nxt - last) * ((d > 0) ? 1 : -1) <= int'(want) * ((d > 0) ? d : -d) &&
           nxt >= 0 && nxt < 2 * int'(PageLines)) begin
      if (nxt != off0 + 1) offs.push_back(nxt);
      nxt += d;
    end
    $display("%s: stride %0d, gap %0d, start depth %0d, %0d lines expected", what, d, gap, want,
             offs.size());
    expect_lines(what, p, offs);
  endtask

  // A stream whose demand runs across two page boundaries (pf.rst, "Page and window rule" and
  // CONT): a first miss at line 50 of page p, confirmed at gap 29 by a hit on line 51 (start
  // depth want_of(29)), then demand hits (PF_HIT, which leaves the depth as it is) on every
  // line up to line 10 of page p + 2, one every EvtGap cycles. Before the demand leaves page p
  // the stream has run ahead into page p + 1 (lines up to 63 + depth); after it, every line up
  // to the last demand line plus the depth is issued once, none skipped, none twice.
  task automatic d_cross();
    localparam int unsigned EvtGap = 16;
    line_t p;
    int offs[$];
    int unsigned want;
    int last_pos;
    clear_table();
    p = new_page();
    page_ctr += 3;  // the two pages after p are not drawn again by later cases
    want = want_of(29);
    mark();
    event_of(p | 50, AXL_PFE_DEMAND_MISS);
    wait_cycles(29);
    for (int o = 51; o <= 63; o++) begin
      event_of(p | line_t'(o), AXL_PFE_PF_HIT);
      wait_cycles(EvtGap);
    end
    wait_cycles(Settle);
    range_offs(51, 63 + int'(want), 1, offs);
    $display("stream across pages: start depth %0d, demand at line 63, %0d lines expected", want,
             offs.size());
    expect_lines("stream across pages, demand at the last line of its first page", p, offs);
    mark();
    last_pos = 2 * int'(PageLines) + 10;
    for (int o = int'(PageLines); o <= last_pos; o++) begin
      event_of(p + line_t'(o), AXL_PFE_PF_HIT);
      wait_cycles(EvtGap);
    end
    wait_cycles(Settle);
    offs.delete();
    range_offs(64 + int'(want), last_pos + int'(want), 1, offs);
    expect_lines("stream across pages, demand through two page boundaries", p, offs);
  endtask

  // A confirmed ascending stream whose page after is the first page of the scratchpad window
  // stops at its page end (pf.rst, "Page and window rule").
  task automatic d_cross_window();
    line_t w;
    line_t p;
    int offs[$];
    clear_table();
    // Window: a CacheBytes-aligned region; p is the last page below it.
    w = (line_t'($urandom()) << (WinW - OffW)) | (line_t'(1) << (LineAddrW - 1));
    w = w & ~((line_t'(1) << (WinW - OffW)) - 1);
    p = w - line_t'(PageLines);
    @(negedge clk);
    csr.spm_base = {w, 6'd0};
    wait_cycles(4);
    mark();
    event_of(p | 58, AXL_PFE_DEMAND_MISS);
    wait_cycles(29);
    event_of(p | 59, AXL_PFE_PF_HIT);
    wait_cycles(Settle);
    range_offs(59, 63, 1, offs);
    expect_lines("stream below the scratchpad window, at its page end", p, offs);
    @(negedge clk);
    csr.spm_base = '1;
    wait_cycles(4);
  endtask

  // Scratchpad window, pf_enable, pf_part_enable and the hint NONE: nothing is issued.
  task automatic d_silent();
    line_t p;
    int offs[$];
    // Window: spm_base names this page's window.
    clear_table();
    p = new_page();
    @(negedge clk);
    csr.spm_base = {p, 6'd0};
    wait_cycles(4);
    mark();
    event_of(p | 4, AXL_PFE_DEMAND_MISS);
    wait_cycles(29);
    event_of(p | 5, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    expect_lines("stream in the scratchpad window", p, offs);
    @(negedge clk);
    csr.spm_base = '1;
    // Partition disabled.
    clear_table();
    p = new_page();
    @(negedge clk);
    csr.pf_part_enable[2] = 1'b0;
    wait_cycles(4);
    mark();
    event_of(p | 4, AXL_PFE_DEMAND_MISS, 3'd2);
    wait_cycles(29);
    event_of(p | 5, AXL_PFE_DEMAND_MISS, 3'd2);
    wait_cycles(Settle);
    expect_lines("partition with pf_part_enable clear", p, offs);
    @(negedge clk);
    csr.pf_part_enable[2] = 1'b1;
    // Hint NONE.
    clear_table();
    p = new_page();
    mark();
    event_of(p | 4, AXL_PFE_DEMAND_MISS, 3'd0, AXL_PF_NONE);
    wait_cycles(29);
    event_of(p | 5, AXL_PFE_DEMAND_MISS, 3'd0, AXL_PF_NONE);
    wait_cycles(Settle);
    expect_lines("hint NONE", p, offs);
    // Prefetcher off.
    clear_table();
    p = new_page();
    @(negedge clk);
    csr.pf_enable = 1'b0;
    mark();
    event_of(p | 4, AXL_PFE_DEMAND_MISS);
    wait_cycles(29);
    event_of(p | 5, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    expect_lines("pf_enable low", p, offs);
    @(negedge clk);
    csr.pf_enable = 1'b1;
    wait_cycles(4);
  endtask

  // Slot budget: with answers held, never more than B prefetches in flight; released answers
  // let the stream go on.
  task automatic d_budget();
    line_t p;
    int unsigned b;
    clear_table();
    @(negedge clk);
    csr.pf_budget = 7'd3;
    wait_cycles(4);
    clear_table();
    b = budget_in_use();
    p = new_page();
    hold = 1'b1;
    mark();
    event_of(p | 2, AXL_PFE_DEMAND_MISS);
    wait_cycles(20);
    event_of(p | 3, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    if (unsigned'(issued.size()) != b) begin
      fail($sformatf("budget %0d with held answers: %0d prefetches issued", b, issued.size()));
    end
    hold = 1'b0;
    wait_cycles(Settle);
    if (unsigned'(issued.size()) <= b) fail("budget: no prefetch after the answers were released");
    @(negedge clk);
    csr.pf_budget = 7'(PfBudget);
    wait_cycles(4);
  endtask

  // Per-bank credits: with answers held and a deep stream, a bank receives exactly
  // NumMshr - pf_mshr_reserve prefetches (when the budget allows as many); with its free count
  // at the reserve it receives none, and they resume when the count rises above it.
  task automatic d_credits();
    line_t p;
    int unsigned res;
    int unsigned cred;
    int unsigned n_k[NumBanks];
    int unsigned tot;
    int unsigned exp_tot;
    res  = (NumMshr > 2) ? NumMshr - 2 : 1;
    cred = NumMshr - res;
    clear_table();
    @(negedge clk);
    csr.pf_mshr_reserve = 5'(res);
    wait_cycles(4);
    p = new_page();
    hold = 1'b1;
    mark();
    event_of(p | 1, AXL_PFE_DEMAND_MISS);
    wait_cycles(17);
    event_of(p | 2, AXL_PFE_PF_HIT);
    wait_cycles(Settle);
    for (int unsigned k = 0; k < NumBanks; k++) n_k[k] = 0;
    foreach (issued[i]) n_k[bank_of(issued[i])]++;
    // The stream's run-ahead (start depth at gap 17) and the budget bound what it may ask for.
    exp_tot = want_of(17) + 1;
    if (exp_tot > budget_in_use()) exp_tot = budget_in_use();
    tot = 0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (n_k[k] > cred)
        fail($sformatf("bank %0d received %0d prefetches, %0d credits", k, n_k[k], cred));
      tot += n_k[k];
    end
    if (tot > exp_tot)
      fail($sformatf("credits: %0d prefetches, the stream asks for %0d", tot, exp_tot));
    if (NumBanks == 1 && tot != ((exp_tot < cred) ? exp_tot : cred)) begin
      fail($sformatf("one bank, %0d credits: %0d prefetches issued", cred, tot));
    end
    // Free count at the reserve: nothing; above it: the stream goes on.
    hold = 1'b0;
    @(negedge clk);
    for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = FreeW'(res);
    wait_cycles(Settle);
    mark();
    event_of(p | 3, AXL_PFE_PF_HIT);
    wait_cycles(Settle);
    if (issued.size() != 0) begin
      fail($sformatf("%0d prefetches with every bank's free count at the reserve", issued.size()));
    end
    @(negedge clk);
    for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = FreeW'(NumMshr);
    wait_cycles(Settle);
    if (issued.size() == 0) fail("no prefetch after the free count rose above the reserve");
    @(negedge clk);
    csr.pf_mshr_reserve = '0;
    wait_cycles(4);
  endtask

  // A dropped prefetch is issued again under its tag, and no other line twice.
  task automatic d_drop();
    line_t p;
    line_t l;
    int n;
    int unsigned tag0;
    clear_table();
    p = new_page();
    l = p | 21;
    drop_left[l] = 1;
    mark();
    event_of(p | 20, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    n = 0;
    tag0 = 0;
    foreach (issued[i]) begin
      if (issued[i] == l) begin
        if (n == 0) tag0 = issued_tag[i];
        else if (issued_tag[i] != tag0) fail("dropped line re-issued under another tag");
        n++;
      end
    end
    if (drops_at(l) != 1) fail("drop: the line was never answered with pf_drop");
    else if (n != 2) fail($sformatf("dropped line requested %0d times, expected 2", n));
    if (issued.size() != 2) fail($sformatf("drop: %0d requests, expected 2", issued.size()));
  endtask

  // In-flight hit: a demand merged into a prefetch's MSHR ahead of the demand pointer raises
  // the depth by one; a second access to that line raises nothing.
  task automatic d_raise();
    line_t p;
    int offs[$];
    int unsigned want;
    clear_table();
    p = new_page();
    // Answers are not held: held answers would exhaust the credits of a bank of four MSHRs.
    // The unit knows a line as in flight only from the event kind the bank sends.
    mark();
    event_of(p | 4, AXL_PFE_DEMAND_MISS);
    wait_cycles(100);
    event_of(p | 5, AXL_PFE_INFLIGHT_HIT);
    wait_cycles(Settle);
    // want_of(100) = 2 (the confirming in-flight hit is at last + 1: it raises the depth too,
    // unless the budget rule gives the start depth after it; both are counted below).
    want = want_of(100);
    begin
      string got;
      got = "";
      foreach (issued[i]) got = {got, $sformatf(" %0d", int'(issued[i][5:0]))};
      $display("confirmation by an in-flight hit at gap 100: offsets%s", got);
    end
    if (issued.size() < 1 + want || issued.size() > 2 + want) begin
      fail($sformatf(
           "confirmation at gap 100: %0d lines, expected %0d or %0d",
           issued.size(),
           1 + want,
           2 + want
           ));
    end
    mark();
    // Demand reaches line 6 (in flight): last moves by one and the depth rises by one.
    event_of(p | 6, AXL_PFE_INFLIGHT_HIT);
    wait_cycles(Settle);
    if (issued.size() != 2) begin
      string got;
      got = "";
      foreach (issued[i]) got = {got, $sformatf(" %0d", int'(issued[i][5:0]))};
      fail($sformatf(
           {
             "in-flight hit on line 6, demand pointer 5: %0d new lines (offsets%s), expected 2",
             " (the demand pointer moves by one, the depth rises by one)"
           },
           issued.size(),
           got
           ));
    end
    mark();
    event_of(p | 6, AXL_PFE_INFLIGHT_HIT);
    wait_cycles(Settle);
    offs.delete();
    expect_lines("second in-flight hit on the same line", p, offs);
  endtask

  // -------------------------------------------------------------------------------------------
  // Directed checks of the re-issue bound, the release of waiting slots and the window in use
  // (pf.rst, "Dropped prefetches", "Register values in use", "Page and window rule")
  // -------------------------------------------------------------------------------------------
  task automatic set_budget(int unsigned b);
    @(negedge clk);
    csr.pf_budget = 7'(b);
    wait_cycles(4);
    clear_table();
  endtask

  // Every bank's free count at the reserve (0): no credit, nothing is issued or re-issued.
  task automatic no_credit();
    @(negedge clk);
    for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = '0;
    wait_cycles(LowLat + 4);
  endtask

  task automatic credits_back();
    @(negedge clk);
    for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = FreeW'(NumMshr);
  endtask

  // A page outside the window that starts at line `w`.
  function automatic line_t page_outside(line_t w);
    line_t p;
    do p = new_page(); while (window_of(p) == w);
    return p;
  endfunction

  // The first misses of `b` + 2 fresh streams, answers held: a stream that is not confirmed
  // issues the one line after its miss, whatever its depth, so exactly `b` lines go when all `b`
  // slots are free, fewer when a slot stayed busy. Then the answers are released.
  task automatic slots_free(string what, int unsigned b);
    line_t p;
    hold = 1'b1;
    mark();
    for (int unsigned i = 0; i < b + 2; i++) begin
      p = new_page();
      event_of(p | 30, AXL_PFE_DEMAND_MISS);
      wait_cycles(12);
    end
    wait_cycles(Settle);
    if (unsigned'(issued.size()) != b) begin
      fail($sformatf(
           "%s: %0d first misses with answers held issued %0d lines, expected %0d (every slot)",
           what,
           b + 2,
           issued.size(),
           b
           ));
    end
    hold = 1'b0;
    wait_cycles(Settle);
  endtask

  // (a) A line the bank drops every time (no victim, or its partition's ways all scratchpad):
  // issued 1 + MaxReissue times, then its slot is free and the line abandoned. With a budget of
  // one slot, nothing else can go while the slot waits; the demand's miss on the abandoned line
  // then confirms the stream, whose next line takes the slot (its re-issue count from zero: one
  // drop, one re-issue), and the abandoned line is not issued again.
  task automatic d_reissue_bound();
    line_t p;
    line_t l;
    int unsigned n_iss;
    int unsigned n_drp;
    string got;
    begin_case("reissue_bound");
    set_budget(1);
    p = new_page();
    l = p | 21;
    drop_left[l] = 1000;
    mark();
    event_of(p | 20, AXL_PFE_DEMAND_MISS);
    wait_cycles(2 * Settle);
    if (drops_at(l) == 0) begin
      fail("the line after the first miss was never answered with pf_drop");
    end else if (count_of(l) != 1 + MaxReissue || drops_at(l) != 1 + MaxReissue) begin
      n_iss = count_of(l);
      n_drp = drops_at(l);
      fail($sformatf(
           "line %h dropped at every answer: issued %0d times (%0d drops), expected 1 + %0d",
           l,
           n_iss,
           n_drp,
           MaxReissue
           ));
    end
    if (unsigned'(issued.size()) != count_of(l)) begin
      fail($sformatf("one slot: other lines issued (offsets%s)", issued_str(p)));
    end
    drop_left.delete(l);
    drop_left[p|22] = 1;
    mark();
    event_of(l, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    if (count_of(p | 22) != 2 || issued.size() != 2) begin
      got = issued_str(p);
      fail($sformatf(
           {
             "after the line was abandoned, the demand's miss on it: offsets%s, expected 22 twice",
             " (the slot free, the new line dropped once and issued again)"
           },
           got
           ));
    end
    if (drops_at(p | 22) != 1) fail("the stream's next line was not answered with pf_drop");
    set_budget(PfBudget);
  endtask

  // (a) The same inside a confirmed stream with the whole budget: the dropped line goes
  // 1 + MaxReissue times, every other line of the run-ahead once.
  task automatic d_reissue_bound_stream();
    line_t p;
    line_t l;
    int unsigned want;
    int unsigned n_iss;
    string got;
    begin_case("reissue_bound_stream");
    clear_table();
    p = new_page();
    l = p | 12;
    drop_left[l] = 1000;
    mark();
    event_of(p | 8, AXL_PFE_DEMAND_MISS);
    wait_cycles(29);
    event_of(p | 9, AXL_PFE_PF_HIT);
    wait_cycles(2 * Settle);
    want = want_of(29);
    if (drops_at(l) == 0) fail("the stream's line 12 was never answered with pf_drop");
    for (int o = 9; o <= 9 + int'(want); o++) begin
      int unsigned exp;
      exp   = (o == 12) ? 1 + MaxReissue : 1;
      n_iss = count_of(p | line_t'(o));
      got   = issued_str(p);
      if (n_iss != exp) begin
        fail($sformatf(
             {
               "stream with line 12 dropped every time: line %0d issued %0d times, expected %0d",
               " (offsets%s)"
             },
             o,
             n_iss,
             exp,
             got
             ));
      end
    end
    if (unsigned'(issued.size()) != want + 1 + MaxReissue) begin
      got = issued_str(p);
      fail($sformatf(
           "stream with a dropped line: %0d requests (offsets%s), expected %0d",
           issued.size(),
           got,
           want + 1 + MaxReissue
           ));
    end
  endtask

  // Lines 11 of pages a and b (first misses at line 10, the second 16 cycles later), both
  // answered with pf_drop while no bank has a credit: two slots wait to issue their line again.
  // The caller holds the answers (hold = 1) and a budget of at least two slots.
  task automatic two_lines_waiting(line_t a, logic [2:0] part_a, line_t b, logic [2:0] part_b);
    mark();
    event_of(a | 10, AXL_PFE_DEMAND_MISS, part_a);
    wait_cycles(16);
    event_of(b | 10, AXL_PFE_DEMAND_MISS, part_b);
    wait_cycles(Settle);
    if (count_of(a | 11) != 1 || count_of(b | 11) != 1 || issued.size() != 2) begin
      fail($sformatf(
           "two first misses: %0d lines issued, expected lines 11 of both pages", issued.size()));
    end
    no_credit();
    drop_every = 1'b1;
    hold = 1'b0;
    wait_cycles(Settle);
    drop_every = 1'b0;
    if (drops_at(a | 11) != 1 || drops_at(b | 11) != 1) begin
      fail("the two lines were not answered with pf_drop");
    end
    if (issued.size() != 2) fail("a dropped line was issued again without a credit");
    if (wait_reissue.num() != 2) fail("model: the two dropped lines do not wait");
  endtask

  // (b) A dropped line waiting for a credit while its partition's pf_part_enable bit is cleared:
  // never issued again (its slot is released), while the dropped line of an enabled partition
  // (the control) is issued again once the credits return. Then a line in flight when the bit is
  // cleared and dropped after: not issued again, with credits. Every slot is free afterwards.
  task automatic d_reissue_part();
    line_t p1;
    line_t p0;
    begin_case("reissue_part");
    set_budget(SmallB);
    hold = 1'b1;
    p1   = new_page();
    p0   = new_page();
    two_lines_waiting(p1, 3'd1, p0, 3'd0);
    @(negedge clk);
    csr.pf_part_enable[1] = 1'b0;
    wait_cycles(8);
    credits_back();
    wait_cycles(Settle);
    if (count_of(p0 | 11) != 2) begin
      fail("control: the dropped line of partition 0 was not issued again when credits returned");
    end
    if (count_of(p1 | 11) != 1) begin
      fail(
          {
          "the dropped line of partition 1 was issued again after pf_part_enable[1] was", " cleared"
          });
    end
    slots_free("after a waiting slot of a disabled partition", SmallB);
    // The bit cleared while the line is in flight, its answer dropped after, credits present.
    @(negedge clk);
    csr.pf_part_enable[1] = 1'b1;
    wait_cycles(4);
    hold = 1'b1;
    p1   = new_page();
    mark();
    event_of(p1 | 10, AXL_PFE_DEMAND_MISS, 3'd1);
    wait_cycles(Settle);
    if (count_of(p1 | 11) != 1) fail("partition 1: its first miss issued no line");
    @(negedge clk);
    csr.pf_part_enable[1] = 1'b0;
    wait_cycles(8);
    drop_left[p1|11] = 1;
    hold = 1'b0;
    wait_cycles(Settle);
    if (drops_at(p1 | 11) != 1) fail("partition 1: the line was not answered with pf_drop");
    if (count_of(p1 | 11) != 1) begin
      fail("a line of partition 1 dropped after pf_part_enable[1] was cleared was issued again");
    end
    slots_free("after a drop to a disabled partition", SmallB);
    @(negedge clk);
    csr.pf_part_enable[1] = 1'b1;
    set_budget(PfBudget);
  endtask

  // (c) A dropped line waiting for a credit when a new scratchpad window covers it: never issued,
  // and its slot released (every slot free once the credits return), while the control line
  // outside the window is issued again. Then the time of the release: with two slots, a line in
  // flight that the new window covers is dropped while a third stream waits for a slot; that
  // stream's line must follow within RelLat cycles of the answer.
  task automatic d_window_release();
    line_t  pw;
    line_t  pc;
    line_t  pd;
    line_t  w;
    longint t_ans;
    longint t_req;
    begin_case("window_release");
    set_budget(SmallB);
    hold = 1'b1;
    pw = new_page();
    w = window_of(pw);
    pc = page_outside(w);
    two_lines_waiting(pw, 3'd0, pc, 3'd0);
    @(negedge clk);
    csr.spm_base = {w, 6'd0};
    csr.spm_ways = MaxWays'(1);
    wait_cycles(8);
    credits_back();
    wait_cycles(Settle);
    if (count_of(pc | 11) != 2) begin
      fail("control: the dropped line outside the window was not issued again");
    end
    if (count_of(pw | 11) != 1) fail("the dropped line in the new window was issued again");
    slots_free("after a waiting slot whose line the new window covers", SmallB);
    @(negedge clk);
    csr.spm_base = '1;
    csr.spm_ways = '0;
    // Release time.
    set_budget(2);
    hold = 1'b1;
    pw = new_page();
    w = window_of(pw);
    pc = page_outside(w);
    pd = page_outside(w);
    mark();
    event_of(pw | 10, AXL_PFE_DEMAND_MISS);
    wait_cycles(16);
    event_of(pc | 10, AXL_PFE_DEMAND_MISS);
    wait_cycles(16);
    event_of(pd | 10, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    if (count_of(pw | 11) != 1 || count_of(pc | 11) != 1 || issued.size() != 2) begin
      fail($sformatf("two slots, three first misses: %0d lines issued, expected 2", issued.size()));
    end
    @(negedge clk);
    csr.spm_base = {w, 6'd0};
    wait_cycles(8);
    drop_left[pw|11] = 1;
    rel_line[pw|11] = 1'b1;
    t_req = -1;
    t_ans = cycle;
    while (drops_at(pw | 11) == 0 && cycle - t_ans < longint'(Settle)) @(posedge clk);
    t_ans = drops_at(pw | 11) != 0 ? drop_cyc[pw|11] : -1;
    wait_cycles(4 * RelLat);
    foreach (issued[i]) if (issued[i] == (pd | 11) && t_req < 0) t_req = issued_cyc[i];
    if (t_ans < 0) begin
      fail("the line in the new window was not answered with pf_drop");
    end else if (t_req < 0) begin
      fail($sformatf(
           {
             "the waiting stream's line was not issued within %0d cycles of the drop of a line",
             " in the window"
           },
           4 * RelLat
           ));
    end else if (t_req - t_ans > longint'(RelLat)) begin
      fail($sformatf(
           {
             "the slot of a dropped line in the window was free only %0d cycles after the",
             " answer, bound %0d"
           },
           t_req - t_ans,
           RelLat
           ));
    end else begin
      $display("window release: the freed slot's next line %0d cycles after the drop",
               t_req - t_ans);
    end
    if (count_of(pw | 11) != 1) fail("the line dropped in the new window was issued again");
    hold = 1'b0;
    rel_line.delete();
    wait_cycles(Settle);
    @(negedge clk);
    csr.spm_base = '1;
    set_budget(PfBudget);
  endtask

  // (d) Several dropped lines waiting for credits when pf_budget, pf_max_depth or pf_streams
  // changes: every waiting slot is released at once, none is issued again when the credits
  // return, and every slot of the new budget is free.
  task automatic d_reg_release(string which);
    line_t p[3];
    int unsigned b_new;
    begin_case({"reg_release_", which});
    set_budget(SmallB);
    hold = 1'b1;
    mark();
    foreach (p[i]) begin
      p[i] = new_page();
      event_of(p[i] | 10, AXL_PFE_DEMAND_MISS);
      wait_cycles(16);
    end
    wait_cycles(Settle);
    if (unsigned'(issued.size()) != SmallB) begin
      fail($sformatf(
           "%0d first misses: %0d lines issued, expected %0d", SmallB, issued.size(), SmallB));
    end
    no_credit();
    drop_every = 1'b1;
    hold = 1'b0;
    wait_cycles(Settle);
    drop_every = 1'b0;
    foreach (p[i]) begin
      if (drops_at(p[i] | 11) != 1) fail($sformatf("line 11 of page %0d was not dropped", i));
    end
    if (unsigned'(issued.size()) != SmallB)
      fail("a dropped line was issued again without a credit");
    if (wait_reissue.num() != SmallB) fail("model: the dropped lines do not wait");
    mark();
    @(negedge clk);
    b_new = SmallB;
    if (which == "pf_budget") begin
      csr.pf_budget = 7'(SmallB - 1);
      b_new = SmallB - 1;
    end else if (which == "pf_max_depth") begin
      csr.pf_max_depth = 7'd2;
    end else begin
      csr.pf_streams = 5'((NumStreams > 1) ? NumStreams - 1 : 2);
    end
    wait_cycles(8);
    credits_back();
    wait_cycles(Settle);
    foreach (p[i]) begin
      if (count_of(p[i] | 11) != 0) begin
        fail($sformatf("a dropped line waiting at the change of %s was issued again", which));
      end
    end
    if (issued.size() != 0) begin
      fail($sformatf("%0d requests after the change of %s with no event", issued.size(), which));
    end
    slots_free({"after a change of ", which, " with every slot waiting"}, b_new);
    clear_table();
    @(negedge clk);
    csr.pf_max_depth = 7'd32;
    csr.pf_streams = 5'(NumStreams);
    csr.pf_budget = 7'(PfBudget);
    wait_cycles(4);
    clear_table();
  endtask

  // (e) The window moves onto the lines of two streams that are issuing: no request into the
  // new window at a handshake from WinLat cycles after the change on (req_ready_i always high),
  // or, with random backpressure, after the window in use took the new value (the spill register
  // empty). (b) The same with the streams' partition disabled instead: no request of it from
  // cycle c + 2 on (the bit registered once, the cycle after it blocked). The streams were issuing
  // when the change came and had lines still to go.
  task automatic d_move(int kind);
    line_t p;
    line_t p2;
    line_t w;
    longint t0;
    int unsigned n_chg;
    int unsigned n_before;
    int unsigned n_late;
    int unsigned want;
    logic [2:0] part;
    longint chg;
    longint from;
    string what;
    string subj;
    if (kind == 0) what = "window_move";
    else if (kind == 1) what = "window_move_backpressure";
    else what = "part_move";
    begin_case(what);
    clear_table();
    rdy_rand = kind == 1;
    part = (kind == 2) ? 3'd1 : 3'd0;
    p = new_page();
    w = window_of(p);
    // A second page in the same window (the window holds at least four pages).
    p2 = w | ((p + line_t'(2 * PageLines)) & line_t'(WinLines - 1));
    want = want_of(17);
    mark();
    event_of(p | 2, AXL_PFE_DEMAND_MISS, part);
    wait_cycles(4);
    event_of(p2 | 2, AXL_PFE_DEMAND_MISS, part);
    wait_cycles(13);
    event_of(p | 3, AXL_PFE_PF_HIT, part);
    wait_cycles(4);
    event_of(p2 | 3, AXL_PFE_PF_HIT, part);
    t0 = cycle;
    while (issued.size() < 5 && cycle - t0 < 64) @(posedge clk);
    wait_cycles($urandom_range(3, 0));
    @(negedge clk);
    if (kind == 2) csr.pf_part_enable[1] = 1'b0;
    else csr.spm_base = {w, 6'd0};
    n_chg = unsigned'(issued.size());
    wait_cycles(Settle);
    chg = (kind == 2) ? pe_chg : spm_chg;
    from = (kind == 1) ? spm_use + 1 : chg + longint'(WinLat);
    n_before = 0;
    n_late = 0;
    foreach (issued[i]) begin
      if (issued_cyc[i] >= from && ((kind == 2) ? issued_part[i] == 1 : window_of(
              issued[i]
          ) == w)) begin
        n_late++;
      end
      if (issued_cyc[i] < chg && issued_cyc[i] >= chg - 8) n_before++;
    end
    $display("%s: %0d lines before the change in cycle %0d, checked from cycle %0d", what, n_chg,
             chg, from);
    if (n_before == 0) fail("no line issued in the 8 cycles before the change");
    if (n_chg >= 2 * (1 + want)) fail("the streams had issued every line before the change");
    if (kind == 2) subj = "of the disabled partition";
    else subj = "into the new window";
    if (n_late != 0) begin
      fail($sformatf("%0d requests %s from cycle %0d (change in cycle %0d)", n_late, subj, from, chg
           ));
    end
    rdy_rand = 1'b0;
    @(negedge clk);
    csr.spm_base = '1;
    csr.pf_part_enable = '1;
    wait_cycles(Settle);
  endtask

  // No stream past the top of the address space: a confirmed ascending stream at the end of the
  // last page issues up to that page's last line and nothing in page 0; a demand miss on line 1
  // of page 0 after it is a new stream (one line), not a continuation.
  task automatic d_top_page();
    line_t p;
    int offs[$];
    begin_case("top_page");
    clear_table();
    // The window away from the top of the address space.
    @(negedge clk);
    csr.spm_base = AddrW'(1) << (AddrW - 2);
    wait_cycles(4);
    p = {{(LineAddrW - 6) {1'b1}}, 6'd0};
    mark();
    event_of(p | 58, AXL_PFE_DEMAND_MISS);
    wait_cycles(29);
    event_of(p | 59, AXL_PFE_PF_HIT);
    wait_cycles(Settle);
    range_offs(59, 63, 1, offs);
    expect_lines("confirmed stream at the end of the top page", p, offs);
    mark();
    event_of(line_t'(1), AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    offs.delete();
    offs.push_back(2);
    expect_lines("demand miss on line 1 of page 0 after the top page's stream", '0, offs);
    @(negedge clk);
    csr.spm_base = '1;
    wait_cycles(4);
  endtask

  // -------------------------------------------------------------------------------------------
  // Main sequence
  // -------------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors = 0;
    page_ctr = $urandom_range(1 << 12);
    rst_n = 1'b1;
    csr = '0;
    csr.hash_mask[0] = $urandom();
    csr.hash_mask[1] = $urandom();
    csr.spm_base = '1;
    csr.pf_enable = 1'b1;
    csr.pf_part_enable = '1;
    csr.pf_max_depth = 7'd32;
    csr.pf_budget = 7'(PfBudget);
    csr.pf_streams = 5'(NumStreams);
    csr.pf_mshr_reserve = '0;
    for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = FreeW'(NumMshr);
    evt_valid = '0;
    evt = '0;
    req_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    hold = 1'b0;
    ans_lat = 4;
    drop_every = 1'b0;
    rdy_rand = 1'b0;
    off_until = -1;
    spm_chg = 0;
    spm_use = 0;
    pe_chg = 0;
    n_drop_ans = 0;
    n_abandon = 0;
    n_reissue = 0;
    cur_case = "reset";
    req_hold = 1'b0;
    hs_prev = 1'b0;
    n_req = 0;
    n_pmu = 0;
    max_busy = 0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      out_k[k]   = 0;
      low_cnt[k] = 0;
      max_out[k] = 0;
    end
    $display("prefetcher %s: %0d banks, %0d streams, budget %0d, max depth %0d, seed %0d", CfgName,
             NumBanks, NumStreams, PfBudget, MaxDepth, seed);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    wait_cycles(4);
    begin_case("first_miss");
    d_first_miss();
    begin_case("streams");
    d_stream("ascending stream", 4, 1, 45);
    d_stream("ascending stream, short gap", 8, 1, 29);
    d_stream("ascending stream, long gap", 8, 1, 100);
    d_stream("descending stream", 40, -1, 45);
    d_stream("strided stream", 8, 3, 45);
    d_stream("stream at the page end", 58, 1, 29);
    d_stream("stream confirmed on its page's last line", 62, 1, 29);
    begin_case("cross");
    d_cross();
    d_cross_window();
    begin_case("raise");
    d_raise();
    begin_case("silent");
    d_silent();
    begin_case("budget");
    d_budget();
    begin_case("credits");
    d_credits();
    begin_case("drop");
    d_drop();
    // Again after the budget, credit and drop checks: the budget returned by pf_budget changes
    // and clears must still be there.
    begin_case("raise_again");
    d_raise();
    d_reissue_bound();
    d_reissue_bound_stream();
    d_reissue_part();
    d_window_release();
    d_reg_release("pf_budget");
    d_reg_release("pf_max_depth");
    d_reg_release("pf_streams");
    d_move(0);
    d_move(1);
    d_move(2);
    d_top_page();
    begin_case("end");
    clear_table();
    if (fl.num() != 0 || wait_reissue.num() != 0) fail("slots still busy at the end");
    $display({"%0d requests, %0d pmu_pf_issued_o strobes, %0d drops, %0d re-issues, %0d lines",
              " abandoned, %0d slots busy at most"}, n_req, n_pmu, n_drop_ans, n_reissue,
               n_abandon, max_busy);
    if (n_req == 0) fail("no prefetch request in the whole run");
    // clear_table() ends many cycles after the last handshake: its strobe has been seen.
    if (n_pmu != n_req) begin
      fail($sformatf("%0d pmu_pf_issued_o strobes for %0d request handshakes", n_pmu, n_req));
    end
    summary();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 200_000;
    /* verilator lint_off ZERODLY */
    #(limit * 2 * HalfPeriod);
    /* verilator lint_on ZERODLY */
    $fatal(1, "watchdog: test did not finish in %0d cycles", limit);
  end

endmodule
