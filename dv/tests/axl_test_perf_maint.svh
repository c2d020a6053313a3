// perf_maint: cycles of maintenance commands with no other traffic, on the specification's
// 100-cycle memory model (every DRAM model answers 100 cycles after the request, without
// backpressure). Each figure runs from the cycle after the APB write of MNT_CMD.GO completes
// to the cycle in which irq_maint_o rises (IRQ_ENABLE.MNT_DONE set, IRQ_STATUS cleared before),
// so it includes the register block's clock-domain crossing both ways (maintenance document,
// "Measured maintenance times"):
// - maint_clean_dirty: a clean of the whole cache with every line dirty (the cache's capacity
//   written as whole lines of one contiguous region, so that every way of every set holds a
//   dirty line); printed beside it, the manager ports' W beats per cycle and the cycles the
//   write-backs take at the manager ports' rate of one beat per cycle each;
// - maint_range_64m: a clean of a 64 MiB range (1,048,576 lines) with 64 dirty lines of the
//   range resident and the rest of the cache empty;
// - maint_range_cache: a clean of a range of exactly the cache's line count, the same 64 lines
//   dirty again.
// The specification gives no figure for maintenance: each PERF line has target=none. The test
// passes on data and completion only: DONE_COUNT advances by one per command, the DRAM models
// hold the reference model's content of every written line in the scope of each clean, and
// every written line reads back the model's data (scoreboard).
class axl_test_perf_maint extends axl_test_feat_base;

  localparam bit [33:0] FillBase = 34'h0100_0000;  // byte address 0x40_0000_0000
  localparam bit [33:0] RangeBase = 34'h0200_0000;  // byte address 0x80_0000_0000
  localparam int RangeLines = 1 << 20;  // 64 MiB
  localparam int NumDirty = 64;  // dirty lines in the 64 MiB range
  // Line stride of those lines: odd, so that they fall into different sets, and small enough
  // that all 64 lie in the range (63 * 16411 < 2^20).
  localparam int DirtyStride = 16411;
  localparam longint IrqTimeout = 2_000_000;  // cycles a command may take before the test fails

  int n_lines;  // lines of the cache
  bit [33:0] dirty[$];  // the dirty lines of the range commands

  function new(axl_env_cfg cfg);
    super.new("perf_maint", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 2 * NumDirty;
    cfg.watchdog_cycles = 6_000_000;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(100);
  endfunction

  // The one PERF line format of the suite (axl_test_base::perf_line) with no target.
  function void perf_info(string pname, real value, string unit);
    $display("PERF name=%s value=%0.3f unit=%s target=none cfg=%s status=INFO", pname, value, unit,
             cfg.cfg_name);
  endfunction

  // Whole-line writes of the lines in q, with the prefetch hint "none".
  task write_list(bit [33:0] q[$]);
    axl_axi_txn t;
    foreach (q[i]) begin
      t = gen.line_write(i % int'(cfg.num_ports), q[i], 6'(i % 16));
      t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      submit(t);
      if (i % 64 == 63) env.wait_open_below(64);
    end
    env.wait_quiet();
  endtask

  task read_list(bit [33:0] q[$]);
    axl_axi_txn t;
    foreach (q[i]) begin
      t = gen.line_read(i % int'(cfg.num_ports), q[i], 6'(16 + i % 16));
      t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      submit(t);
      if (i % 64 == 63) env.wait_open_below(64);
    end
    env.wait_quiet();
  endtask

  // Issues one command whose operands are already written (scope in scope), measures the cycles
  // from the end of the GO write to the rise of irq_maint_o, then checks its completion.
  task timed_go(bit [1:0] op, bit [1:0] scope, string what, output longint cycles);
    longint t0;
    // The clear reaches irq_maint_o through the register block's crossing: allow it some cycles.
    reg_wr(RegIrqStatus, 32'(1 << IrqMntDone));
    t0 = ctrl.cycle;
    while (ctrl.irq_maint !== 1'b0 && ctrl.cycle - t0 < 100) ctrl.wait_cycles(1);
    if (ctrl.irq_maint !== 1'b0) fail($sformatf("%s: irq_maint_o high before GO", what));
    mnt_begin();
    mnt_go(op, scope);
    t0 = ctrl.cycle;
    while (ctrl.irq_maint !== 1'b1 && ctrl.cycle - t0 < IrqTimeout) ctrl.wait_cycles(1);
    cycles = ctrl.cycle - t0;
    if (ctrl.irq_maint !== 1'b1) begin
      fail($sformatf("%s: no irq_maint_o within %0d cycles", what, IrqTimeout));
      finish();
      $finish;
    end
    mnt_wait();
    reg_wr(RegIrqStatus, 32'(1 << IrqMntDone));
  endtask

  // Writes the range operands (first and last line, inclusive) and runs a timed clean.
  task timed_range_clean(bit [33:0] lo, bit [33:0] hi, string what, output longint cycles);
    bit [39:0] a;
    bit [39:0] e;
    a = {lo, 6'd0};
    e = {hi, 6'd63};
    reg_wr(RegMntAddrLo, a[31:0]);
    reg_wr(RegMntAddrHi, {24'd0, a[39:32]});
    reg_wr(RegMntAddrEndLo, e[31:0]);
    reg_wr(RegMntAddrEndHi, {24'd0, e[39:32]});
    timed_go(MntClean, ScopeRange, what, cycles);
  endtask

  virtual task body();
    bit [33:0] fill[$];
    bit [33:0] in_cache_range[$];
    longint cycles;
    real rate;
    real port_lines;
    n_lines = int'(cfg.cache_bytes / 64);
    apb_start();
    reg_wr(RegIrqStatus, 32'hF);
    reg_wr(RegIrqEnable, 32'(1 << IrqMntDone));

    // Whole-cache clean with every line dirty.
    for (int i = 0; i < n_lines; i++) fill.push_back(FillBase + 34'(i));
    write_list(fill);
    note("cache filled with dirty lines");
    foreach (env.dram[m]) env.dram[m].reset_stats();
    timed_go(MntClean, ScopeAll, "whole-cache clean", cycles);
    void'(check_dram_lines(FillBase, FillBase + 34'(n_lines - 1), "whole-cache clean"));
    port_lines = real'(cfg.num_mem_ports) * real'(cfg.mem_bytes()) / 64.0;
    foreach (env.dram[m]) begin
      $display("%s: whole-cache clean: manager port %0d: %0d W beats, %0.3f beats/cycle", name, m,
               env.dram[m].n_w_beats, env.dram[m].write_beats_per_cycle());
    end
    rate = real'(n_lines) / real'(cycles);
    $display("%s: whole-cache clean: %0d lines in %0d cycles, %0.3f lines/cycle", name, n_lines,
             cycles, rate);
    $display("%s: at the manager ports' rate of %0.3f lines/cycle: %0.0f cycles", name, port_lines,
             real'(n_lines) / port_lines);
    perf_info("maint_clean_dirty", real'(cycles), "cycles");

    // Empty the cache (its lines are clean: no data is lost), then dirty lines in the range.
    mnt_begin();
    mnt_go(MntCleanInval, ScopeAll);
    mnt_wait();
    for (int k = 0; k < NumDirty; k++) dirty.push_back(RangeBase + 34'(k * DirtyStride));
    write_list(dirty);
    timed_range_clean(RangeBase, RangeBase + 34'(RangeLines - 1), "64 MiB range clean", cycles);
    void'(check_dram_list(dirty, "64 MiB range clean"));
    $display("%s: 64 MiB range clean (%0d lines, %0d dirty): %0d cycles", name, RangeLines,
             NumDirty, cycles);
    perf_info("maint_range_64m", real'(cycles), "cycles");

    // A range of the cache's line count, walked by line, with the same lines dirty again.
    write_list(dirty);
    timed_range_clean(RangeBase, RangeBase + 34'(n_lines - 1), "cache-size range clean", cycles);
    foreach (dirty[i]) if (dirty[i] < RangeBase + 34'(n_lines)) in_cache_range.push_back(dirty[i]);
    void'(check_dram_list(in_cache_range, "cache-size range clean"));
    $display("%s: range clean of %0d lines (%0d of them dirty): %0d cycles", name, n_lines,
             in_cache_range.size(), cycles);
    perf_info("maint_range_cache", real'(cycles), "cycles");

    // Every written line reads back the model's data.
    read_list(dirty);
    read_list(dirty);
    reg_wr(RegIrqEnable, 32'd0);
  endtask

endclass
