// pf_age: the stream table's age limit (prefetcher document, "State": a stream's age counts the
// cycles since its first event and saturates at 255; "Depth and budget rules": the start depth
// at confirmation is want = min(MaxDepth, 1 + floor(PfLat / gap)), gap the entry's age, PfLat =
// 160 cycles). Demand gaps above 256 cycles must all give the depth of a saturated age (one
// line), whatever the gap's remainder modulo 256; gaps below show the depth rising as the gap
// shrinks. The outcome is counted with the register block's performance counter of issued
// prefetches (PMUn_EVTSEL.EVENT = 16), never read from the design's internals; the scoreboard
// checks the data of every demand read.
//
// One case: the prefetcher is switched off and on (CTRL.PF_ENABLE), which clears the stream
// table and returns the budget; the counter is cleared; a demand whole-line read of line 0 of a
// fresh 4 KiB page (hint normal) opens a stream, which issues line 1 at once (not confirmed:
// the one line after the first event); `gap` cycles later a read of line 2 confirms the stream
// with stride 2 and start depth D = want(gap); the stream then issues lines 4, 6, ... up to
// 2 + 2 D (D lines; the budget, PfBudget lines with one stream in the table, holds them all).
// With no more demand the counter must read 1 + D. Gaps: 270, 300, 400 and 700 cycles (age
// saturated: D = 1; an age that wrapped at 256 would give D = 8, 4, 2 and 1, one that saturated
// at 127 D = 2 in every case), then 100 and 130
// cycles (D = 2), below the saturation; both are well inside the band of ages (80 to 160) that
// gives D = 2, since the age counts the cycles between the prefetcher's events, which follow the
// AR handshakes by the bank's pipeline (the AR-to-AR gap is printed).
//
// Before the first case one line of each bank is read with hint none (no training) and waited
// for: a bank accepts no request during its reset sweep (bank document, "Replacement state":
// Sets * Ways cycles after reset, 512 on the smoke point), so demand reads sent before it ends
// would reach the prefetcher a few cycles apart whatever their gap at the ports.
class axl_test_pf_age extends axl_test_feat_base;

  localparam bit [33:0] PageBase = 34'h02C0_0000;
  localparam int PfLat = 160;
  localparam bit [11:0] RegPmuCtrl = 12'h200;
  localparam bit [11:0] RegPmu0Evtsel = 12'h280;
  localparam bit [11:0] RegPmu0CntLo = 12'h284;
  localparam bit [11:0] RegPmu0CntHi = 12'h288;
  localparam bit [11:0] RegPfDepth = 12'h034;

  int n_case;
  int max_depth;

  function new(axl_env_cfg cfg);
    super.new("pf_age", cfg);
    n_case = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 12;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  // Start depth of a stream confirmed at age `gap` (budget rules), with the age saturated.
  function int want(int gap);
    int age;
    int d;
    age = (gap > 255) ? 255 : gap;
    if (age < 1) age = 1;
    d = 1 + PfLat / age;
    return (d < max_depth) ? d : max_depth;
  endfunction

  // The counters are 48 bits wide: CNT_HI[31:16] is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  task read_count(output longint n);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_rd(RegPmu0CntLo, lo);
    reg_rd(RegPmu0CntHi, hi);
    n = longint'({hi[15:0], lo});
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task one_case(int gap);
    bit [33:0] page;
    axl_axi_txn t0;
    axl_axi_txn t;
    longint n;
    longint ar_gap;
    int exp;
    page = PageBase + 34'(64 * n_case);
    n_case++;
    reg_wr(RegCtrl, 32'h0);
    reg_wr(RegCtrl, 32'h1);
    reg_wr(RegPmuCtrl, 32'h0);
    reg_wr(RegPmu0Evtsel, 32'h00FF_3F10);
    reg_wr(RegPmuCtrl, 32'h3);
    t0 = gen.line_read(0, page, 6'd1);
    submit(t0);
    ctrl.wait_cycles(gap);
    t = gen.line_read(0, page + 34'd2, 6'd2);
    submit(t);
    env.wait_quiet();
    ar_gap = t.t_addr - t0.t_addr;
    ctrl.wait_cycles(1500);
    reg_wr(RegPmuCtrl, 32'h0);
    read_count(n);
    exp = 1 + want(gap);
    note($sformatf(
         "gap %0d cycles (AR to AR %0d): %0d prefetches issued, %0d expected", gap, ar_gap, n, exp
         ));
    if (n != longint'(exp)) begin
      fail($sformatf(
           "gap %0d cycles: %0d prefetches issued, expected %0d (start depth %0d)",
           gap,
           n,
           exp,
           want(
               gap
           )
           ));
    end
    // Both lines of the stream's demand and two of its prefetched lines are read back.
    submit(gen.line_read(1 % int'(cfg.num_ports), page + 34'd1, 6'd3));
    submit(gen.line_read(1 % int'(cfg.num_ports), page + 34'd4, 6'd3));
    env.wait_quiet();
  endtask

  // One line of each bank read with hint none, from the 4 KiB page below the cases' pages;
  // returns once every bank has answered, so each bank has left its reset sweep.
  task banks_ready();
    axl_axi_txn t;
    for (int unsigned b = 0; b < cfg.num_banks; b++) begin
      bit [33:0] l;
      l = PageBase - 34'd64;
      while (env.ref_mem.map.bank_of(l) != b && l < PageBase - 34'd1) l++;
      if (env.ref_mem.map.bank_of(l) != b)
        fail($sformatf("no line of bank %0d below the pages", b));
      t = gen.line_read(0, l, 6'd4);
      t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      submit(t);
    end
    env.wait_quiet();
  endtask

  virtual task body();
    bit [31:0] d;
    apb_start();
    banks_ready();
    reg_rd(RegPfDepth, d);
    max_depth = int'(d[6:0]);
    note($sformatf("PF_DEPTH %h: MAX_DEPTH %0d, BUDGET %0d", d, d[6:0], d[14:8]));
    one_case(270);
    one_case(300);
    one_case(400);
    one_case(700);
    one_case(100);
    one_case(130);
  endtask

endclass
