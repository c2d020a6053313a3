// perf_miss_bw_dirty: the miss-bandwidth test with every victim dirty. Before the measurement
// every line of the cache's capacity is written (a region of the capacity, whole lines,
// so that every way of every set holds a dirty line); the random read misses of perf_miss_bw
// then evict a dirty line each, and the write-backs share the manager ports with the refills.
// The figure is the smallest, over the manager ports, of R beats per cycle between the port's
// first and last R beat; the target is the specification's 0.9 beats per cycle per manager
// port (Gateway).
class axl_test_perf_miss_bw_dirty extends axl_test_perf_miss_bw;

  function new(axl_env_cfg cfg);
    super.new(cfg, "perf_miss_bw_dirty");
    perf_name = "miss_bw_dirty";
  endfunction

  virtual function void configure();
    super.configure();
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  virtual task prepare();
    bit [33:0] base;
    int n;
    axl_axi_txn t;
    base = 34'h0100_0000;  // byte address 0x40_0000_0000
    n = int'(cfg.cache_bytes / 64);
    for (int i = 0; i < n; i++) begin
      t = gen.line_write(i % int'(cfg.num_ports), base + 34'(i), 6'(i % 16));
      t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      submit(t);
      if (i % 64 == 63) env.wait_open_below(64);
    end
    env.wait_quiet();
  endtask

  // The measurement of perf_miss_bw, then the write side of each manager port over the same
  // run: write bursts (write-backs), W beats and W beats per cycle between the first and last W
  // beat, printed for the analysis of the write-back path (no target).
  virtual task body();
    super.body();
    foreach (env.dram[m]) begin
      $display("%s: manager port %0d: %0d reads, %0d writes, %0d W beats, %0.3f W beats/cycle",
               name, m, env.dram[m].n_reads, env.dram[m].n_writes, env.dram[m].n_w_beats,
               env.dram[m].write_beats_per_cycle());
    end
  endtask

endclass
