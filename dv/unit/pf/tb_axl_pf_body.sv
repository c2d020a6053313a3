// Body of the stream prefetcher unit testbench, shared by the per-configuration tops
// tb_axl_pf_gw, tb_axl_pf_ctl and tb_axl_pf_smoke. doc/pf.rst is the specification it checks
// (with the bank hash of doc/architecture.rst for the credits).
//
// Bank side: the testbench drives each bank's training events (one per bank per cycle) and
// free MSHR count, and answers every prefetch after a set latency, or holds the answers, or
// answers a chosen line once with rsp.pf_drop = 1.
// Checks on every cycle: request fields (op, src, tag below the budget in use, line address
// with offset zero, alloc, qos zero, part and hint of the event that trained the stream, every
// other field zero); req_o stable and req_valid_o held until taken; a tag is not issued while
// in flight, except the re-issue of a dropped line under its tag; no line twice in flight;
// busy slots never above the budget in use; per bank, prefetches outstanding never above
// NumMshr - pf_mshr_reserve, and none issued to a bank whose free count has been at or below
// the reserve for LowLat cycles; no request into the scratchpad window; no request outside the
// pages of the events sent and the page after each; pmu_pf_issued_o (a strobe from a flop)
// high in every cycle after a request handshake and in no other cycle, low in reset and in the
// first cycle after it, and as many strobes as handshakes at the end. Directed checks (exact
// sets of lines): first-miss training, start depth from the observed gap (three gaps),
// ascending, descending and strided streams, the page end (a confirmed ascending stream runs
// ahead into the page after), a stream whose demand runs across two page boundaries, the
// scratchpad window, pf_enable, pf_part_enable and the hint NONE, the slot budget with held
// answers, the per-bank credits and the free-count rule, the re-issue of a dropped line, and
// the depth raise of an in-flight hit (once per line).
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
  localparam int unsigned IssueLat = 12;  // cycles: event on evt_valid_i to its first request
  localparam int unsigned Settle = 150;  // cycles after which a directed set is complete
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned FreeW = MshrIdxW + 1;  // width of a free MSHR count
  localparam int unsigned LowLat = 4;  // cycles for a free count to stop issues to its bank
  localparam time HalfPeriod = 5;

  typedef logic [LineAddrW-1:0] line_t;

  typedef struct {
    line_t       line;
    int unsigned bank;
    longint      t;
    longint      due;   // answer cycle (HOLD: never, until released)
    bit          drop;  // answered with pf_drop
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

  // Bank side
  fl_t fl[int unsigned];  // in flight, by tag
  bit wait_reissue[int unsigned];  // tag answered with pf_drop, line kept for its re-issue
  line_t drop_line[int unsigned];
  int unsigned out_k[NumBanks];  // prefetches outstanding per bank
  int unsigned low_cnt[NumBanks];  // cycles the free count has been at or below the reserve
  bit hold;  // answers held until hold is cleared
  int unsigned ans_lat;
  bit drop_armed;  // the next request of drop_target is answered with pf_drop
  line_t drop_target;
  int unsigned n_reissue;
  int unsigned max_busy;
  int unsigned max_out[NumBanks];
  line_t issued[$];  // lines issued since mark()
  int unsigned issued_tag[$];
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

  // Request stability
  bit req_hold;
  axl_req_t req_prev;

  // Event queue per bank
  axl_pf_event_t evq[NumBanks][$];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors, stopped", errors);
      $finish;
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

  function automatic int unsigned budget_in_use();
    int unsigned b;
    b = (32'(csr.pf_budget) < PfBudget) ? 32'(csr.pf_budget) : PfBudget;
    return (b == 0) ? 1 : b;
  endfunction

  function automatic bit in_window(line_t l);
    logic [AddrW-1:0] a;
    a = {l, 6'd0};
    return a[AddrW-1:WinW] == csr.spm_base[AddrW-1:WinW];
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
    line_t l;
    line_t pg;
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
    if (tag >= budget_in_use()) begin
      fail($sformatf("tag %0d at or above the budget in use %0d", tag, budget_in_use()));
    end
    if (in_window(l)) fail($sformatf("prefetch of line %h in the scratchpad window", l));
    if (fl.exists(tag)) fail($sformatf("tag %0d issued while in flight", tag));
    if (wait_reissue.exists(tag) && drop_line[tag] != l) begin
      fail($sformatf(
           "tag %0d re-issued with line %h, its dropped line was %h", tag, l, drop_line[tag]));
    end
    foreach (fl[t]) if (fl[t].line == l) fail($sformatf("line %h requested twice in flight", l));
    // Page rule (pf.rst, "Page and window rule"): a stream prefetches in its own page and, a
    // confirmed ascending one, in the page after; its page is that of an event it trained on.
    if (exp_part.exists(l >> 6)) pg = l >> 6;
    else pg = (l >> 6) - 1;
    if (!exp_part.exists(pg)) begin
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
    check_req();
    tag = 32'(req.tag);
    f.line = req.addr[AddrW-1:OffW];
    k = bank_of(f.line);
    f.bank = k;
    f.t = cycle;
    f.due = cycle + longint'(ans_lat);
    f.drop = drop_armed && f.line == drop_target;
    if (f.drop) drop_armed = 1'b0;
    if (wait_reissue.exists(tag)) begin
      wait_reissue.delete(tag);
      drop_line.delete(tag);
      n_reissue++;
    end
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
    busy = unsigned'(fl.num()) + unsigned'(wait_reissue.num());
    if (busy > budget_in_use()) begin
      fail($sformatf("%0d slots busy, budget in use %0d", busy, budget_in_use()));
    end
    if (busy > max_busy) max_busy = busy;
    issued.push_back(f.line);
    issued_tag.push_back(tag);
    n_req++;
  endfunction

  function automatic void observe();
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
    if (req_hold && (!req_valid || req !== req_prev)) fail("request changed before it was taken");
    if (req_valid && req_ready) on_req();
    req_hold = req_valid && !req_ready;
    req_prev = req;
    if (rsp_valid) begin
      int unsigned tag;
      tag = 32'(rsp.tag);
      out_k[fl[tag].bank]--;
      if (rsp.pf_drop) begin
        wait_reissue[tag] = 1'b1;
        drop_line[tag] = fl[tag].line;
      end
      fl.delete(tag);
    end
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (32'(mshr_free[k]) <= 32'(csr.pf_mshr_reserve)) low_cnt[k]++;
      else low_cnt[k] = 0;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Driving, on the falling edge
  // -------------------------------------------------------------------------------------------
  function automatic void drive();
    int unsigned due[$];
    evt_valid = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (evq[k].size() > 0) begin
        evt_valid[k] = 1'b1;
        evt[k] = evq[k].pop_front();
      end
    end
    rsp_valid = 1'b0;
    rsp = '0;
    if (!hold) begin
      foreach (fl[t]) if (fl[t].due <= cycle) due.push_back(t);
      if (due.size() > 0) begin
        rsp_valid = 1'b1;
        rsp.src = AXL_SRC_PF;
        rsp.op = AXL_OP_PREFETCH;
        rsp.tag = ReqTagW'(due[0]);
        rsp.resp = AXL_RESP_OKAY;
        rsp.pf_drop = fl[due[0]].drop;
      end
    end
    req_ready = 1'b1;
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
    while (fl.num() > 0) @(posedge clk);
    @(negedge clk);
    csr.pf_enable = 1'b0;
    wait_cycles(4 + budget_in_use());
    while (fl.num() > 0) @(posedge clk);
    wait_reissue.delete();
    drop_line.delete();
    @(negedge clk);
    csr.pf_enable = 1'b1;
    wait_cycles(4);
    issued.delete();
    issued_tag.delete();
  endtask

  task automatic mark();
    issued.delete();
    issued_tag.delete();
  endtask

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
    int n;
    int unsigned tag0;
    clear_table();
    p = new_page();
    drop_target = p | 21;
    drop_armed = 1'b1;
    n_reissue = 0;
    mark();
    event_of(p | 20, AXL_PFE_DEMAND_MISS);
    wait_cycles(Settle);
    n = 0;
    tag0 = 0;
    foreach (issued[i]) begin
      if (issued[i] == drop_target) begin
        if (n == 0) tag0 = issued_tag[i];
        else if (issued_tag[i] != tag0) fail("dropped line re-issued under another tag");
        n++;
      end
    end
    if (drop_armed) fail("drop: the line was never requested");
    else if (n != 2 || n_reissue != 1) begin
      fail($sformatf("dropped line requested %0d times (%0d re-issues), expected 2", n, n_reissue));
    end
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
  // Main sequence
  // -------------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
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
    drop_armed = 1'b0;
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
    d_first_miss();
    d_stream("ascending stream", 4, 1, 45);
    d_stream("ascending stream, short gap", 8, 1, 29);
    d_stream("ascending stream, long gap", 8, 1, 100);
    d_stream("descending stream", 40, -1, 45);
    d_stream("strided stream", 8, 3, 45);
    d_stream("stream at the page end", 58, 1, 29);
    d_stream("stream confirmed on its page's last line", 62, 1, 29);
    d_cross();
    d_cross_window();
    d_raise();
    d_silent();
    d_budget();
    d_credits();
    d_drop();
    // Again after the budget, credit and drop checks: the budget returned by pf_budget changes
    // and clears must still be there.
    d_raise();
    clear_table();
    if (fl.num() != 0 || wait_reissue.num() != 0) fail("slots still busy at the end");
    $display("%0d requests, %0d pmu_pf_issued_o strobes, %0d re-issues, %0d slots busy at most",
             n_req, n_pmu, n_reissue, max_busy);
    if (n_req == 0) fail("no prefetch request in the whole run");
    // clear_table() ends many cycles after the last handshake: its strobe has been seen.
    if (n_pmu != n_req) begin
      fail($sformatf("%0d pmu_pf_issued_o strobes for %0d request handshakes", n_pmu, n_req));
    end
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
