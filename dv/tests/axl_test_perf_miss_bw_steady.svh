// perf_miss_bw_steady: steady-state miss bandwidth with the specification's 100-cycle memory.
// CTRL is written 0 after reset (its PF_ENABLE resets to 1): no prefetch, no scrub; one line of
// each bank is read and waited for (the banks' reset sweep is over). Then every port
// offers an AR in every cycle while it has fewer than PortRdOutstanding reads in flight: a
// whole-line INCR read, prefetch hint "none", of a line never read before, uniform over the
// 2^26 lines from byte 0x1_0000_0000; AXI IDs 0 to 63 in turn, one counter for all ports. The
// pending queue of each driver is topped up at every falling edge, so the driver, which takes
// at most one read per rising edge, never lacks one. RREADY and BREADY are always high.
// DRAM models (set_fixed_latency(100)): a read's first R beat is handshaken at the 100th rising
// edge after the edge of its AR handshake at the manager port (RVALID rises in the cycle
// before), or later while earlier reads hold R: in AR order, one beat per cycle, no gaps.
// Figure: R beats of each manager port per cycle over the WindowCycles cycles from edge
// t0 + WarmCycles to edge t0 + WarmCycles + WindowCycles, t0 the edge of the stream's first
// AR handshake at any subordinate port (beats after the start edge up to the end edge); the
// PERF value is the smallest over the manager ports, target 0.9 (Gateway). Each PartCycles-
// cycle part of the window is printed per manager port. Then the offer stops (the reads
// already queued still go) and every read completes and is checked by the scoreboard.
// Own checks: the mean over the window of each port's reads in flight is at least 30 of 32;
// every completed read was of a line no other read had; the window has cycles and beats on
// every manager port; the scoreboard checks at least as many reads as lines the window refilled.
class axl_test_perf_miss_bw_steady extends axl_test_base;

  localparam int WarmCycles = 400;
  localparam int WindowCycles = 2500;
  localparam int PartCycles = 250;
  localparam int NumParts = WindowCycles / PartCycles;
  localparam int TopUpDepth = 2;  // reads queued in each driver at each falling edge
  localparam int Latency = 100;  // the specification's memory model
  localparam real FullShare = 30.0 / 32.0;  // mean in flight over the port limit, at least
  localparam bit [11:0] RegCtrl = 12'h010;  // registers document, "Register map"
  localparam bit [33:0] LineBase = 34'h0400_0000;  // byte address 0x1_0000_0000
  localparam int unsigned LineSpan = 32'h0400_0000;  // 2^26 lines, 4 GiB

  axl_apb_driver apb;
  bit seen[bit [33:0]];  // lines drawn so far
  bit [5:0] next_id;
  int n_offered;  // reads of the measured stream
  int n_warm;  // reads before it, one per bank

  function new(axl_env_cfg cfg);
    super.new("perf_miss_bw_steady", cfg);
    next_id = '0;
    n_offered = 0;
    n_warm = 0;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 100_000;
  endfunction

  virtual function void configure_env();
    apb = new(cfg.apb_vif);
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(Latency);
    foreach (env.drv[p]) begin
      env.drv[p].max_rd = int'(axl_pkg::PortRdOutstanding);
      env.drv[p].ar_delay_min = 0;
      env.drv[p].ar_delay_max = 0;
      env.drv[p].rready_pct = 100;
      env.drv[p].bready_pct = 100;
    end
  endfunction

  // CTRL = 0, read back: the measurement assumes the prefetcher and the scrubber are off.
  task ctrl_off();
    bit err;
    bit [31:0] d;
    apb.init();
    repeat (2) @(cfg.apb_vif.drv_cb);
    apb.write(RegCtrl, 32'h0, err);
    if (err) fail("APB write of CTRL: PSLVERR");
    apb.read(RegCtrl, d, err);
    if (err) fail("APB read of CTRL: PSLVERR");
    if (d != 32'h0) fail($sformatf("CTRL reads %h after a write of 0", d));
  endtask

  // A whole-line read of a line not drawn before.
  function axl_axi_txn new_read(int p);
    bit [33:0] l;
    axl_axi_txn t;
    do l = LineBase + 34'($urandom_range(LineSpan - 1, 0)); while (seen.exists(l));
    seen[l] = 1'b1;
    t = gen.line_read(p, l, next_id);
    t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
    next_id++;
    n_offered++;
    return t;
  endfunction

  function void top_up();
    foreach (env.drv[p]) begin
      while (env.drv[p].pending() < TopUpDepth) submit(new_read(p));
    end
  endfunction

  // One line of each bank, below the measured region, read with hint none and waited for: a
  // bank takes no request during its reset sweep (bank document, "Replacement state": Sets *
  // Ways cycles after reset), and reads queued behind the sweep would start the measurement
  // with a burst instead of the steady state.
  task banks_ready();
    bit [33:0] l;
    axl_axi_txn t;
    for (int unsigned b = 0; b < cfg.num_banks; b++) begin
      l = LineBase - 34'd1;
      while (env.ref_mem.map.bank_of(l) != b && l > LineBase - 34'd64) l--;
      if (env.ref_mem.map.bank_of(l) != b)
        fail($sformatf("no line of bank %0d below the region", b));
      seen[l] = 1'b1;
      t = gen.line_read(0, l, 6'd0);
      t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      n_warm++;
      submit(t);
    end
    env.wait_quiet();
  endtask

  function bit any_ar_accepted();
    foreach (env.drv[p]) if (env.drv[p].reads_accepted() > 0) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    longint t0;
    longint c;
    longint cyc_mark[NumParts+1];
    longint beats[NumParts+1][2];
    longint in_flight_sum[4];
    longint n_samples;
    int k;
    int nm;
    real bw;
    real worst;
    real mean;
    longint win_beats;
    longint cyc_win;
    longint part_beats;
    longint part_cyc;
    nm = int'(cfg.num_mem_ports);
    ctrl_off();
    banks_ready();
    foreach (in_flight_sum[p]) in_flight_sum[p] = 0;
    n_samples = 0;
    t0 = -1;
    k = 0;
    // One iteration per rising edge: each falling edge tops up the queues and then samples what
    // the drivers and DRAM models retired at the rising edge just past (ctrl.cycle).
    forever begin
      top_up();
      ctrl.wait_cycles(1);
      c = ctrl.cycle;
      if (t0 < 0 && any_ar_accepted()) t0 = c;
      if (t0 < 0) continue;
      if (c > t0 + longint'(WarmCycles)) begin
        foreach (env.drv[p]) in_flight_sum[p] += longint'(env.drv[p].reads_in_flight());
        n_samples++;
      end
      if (c >= t0 + longint'(WarmCycles) + longint'(k * PartCycles)) begin
        cyc_mark[k] = c;
        for (int m = 0; m < nm; m++) beats[k][m] = env.dram[m].n_r_beats;
        k++;
        if (k > NumParts) break;
      end
    end
    $display("%s: first AR handshake at cycle %0d, window cycles %0d to %0d", name, t0,
             cyc_mark[0], cyc_mark[NumParts]);
    // The offer stops; the reads queued so far are issued and complete.
    env.wait_quiet();
    cyc_win = cyc_mark[NumParts] - cyc_mark[0];
    if (cyc_win <= 0) fail($sformatf("the window has %0d cycles", cyc_win));
    if (n_samples <= 0) fail("no sample of the reads in flight in the window");
    foreach (env.drv[p]) begin
      mean = (n_samples > 0) ? real'(in_flight_sum[p]) / real'(n_samples) : 0.0;
      $display("%s: port %0d: mean reads in flight over the window %0.2f of %0d", name, p, mean,
               env.drv[p].max_rd);
      if (mean < FullShare * real'(axl_pkg::PortRdOutstanding)) begin
        fail($sformatf(
             "port %0d held %0.2f reads in flight on average, at least %0.2f needed",
             p,
             mean,
             FullShare * real'(axl_pkg::PortRdOutstanding)
             ));
      end
    end
    worst = -1.0;
    win_beats = 0;
    for (int m = 0; m < nm; m++) begin
      for (int i = 0; i < NumParts; i++) begin
        part_beats = beats[i+1][m] - beats[i][m];
        part_cyc = cyc_mark[i+1] - cyc_mark[i];
        bw = (part_cyc > 0) ? real'(part_beats) / real'(part_cyc) : 0.0;
        $display("%s: manager port %0d: part %0d (cycles %0d to %0d): %0d R beats, %0.3f/cycle",
                 name, m, i, cyc_mark[i], cyc_mark[i+1], part_beats, bw);
      end
      win_beats += beats[NumParts][m] - beats[0][m];
      bw = (cyc_win > 0) ? real'(beats[NumParts][m] - beats[0][m]) / real'(cyc_win) : 0.0;
      $display("%s: manager port %0d: %0d R beats in %0d cycles, %0.3f beats/cycle", name, m,
               beats[NumParts][m] - beats[0][m], cyc_win, bw);
      if (beats[NumParts][m] == beats[0][m]) fail($sformatf("manager port %0d: no R beat", m));
      if (worst < 0.0 || bw < worst) worst = bw;
    end
    // Every refill of the window is a distinct line and so a distinct read to check.
    cfg.min_reads = 32'(win_beats / (64 / longint'(cfg.mem_bytes())));
    $display("%s: %0d reads offered, at least %0d to be checked", name, n_offered, cfg.min_reads);
    if (cyc_win > 0 && win_beats > 0) perf_line("miss_bw_steady", worst, "beats/cycle", 1'b1, 0.9);
  endtask

  // Every completed read was of its own line, and every offered read completed.
  virtual function void check();
    bit done_line[bit [33:0]];
    bit [33:0] l;
    bit [33:0] first_dup;
    int n;
    int n_dup;
    n = 0;
    n_dup = 0;
    foreach (env.done_q[i]) begin
      if (!env.done_q[i].is_read()) continue;
      n++;
      l = env.done_q[i].addr[39:6];
      if (done_line.exists(l)) begin
        if (n_dup == 0) first_dup = l;
        n_dup++;
      end
      done_line[l] = 1'b1;
    end
    if (n_dup != 0) begin
      fail($sformatf(
           "%0d reads of a line read before, the first of line %h", n_dup, {first_dup, 6'd0}));
    end
    if (n != n_offered + n_warm) begin
      fail($sformatf("%0d reads completed, %0d offered", n, n_offered + n_warm));
    end
  endfunction

endclass
