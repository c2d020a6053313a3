// sw_driver: the C driver and the error-handling example of sw/, as shipped, run against the
// top level through the DPI-C bridge (dv/sw/axl_sw_bridge.cpp): each register access the
// driver makes is performed here on the APB with its own width and address.
//
// Every access the driver makes must be one 32-bit access at a word-aligned offset inside the
// 4 KiB window (the driver's header) and must complete without PSLVERR (the driver checks
// every precondition the block answers with PSLVERR). Expected values come from the register
// document (reset values, release 1.0, the geometry fields of the configuration), from the
// driver's documented return codes, and from the reference model through the scoreboard and
// the DRAM checks of the feature-test base; none from the design.
// Steps: bring-up (ID, VERSION, geometry, interrupt enable); partition moves (ways of
// partitions 0 and 1 split, refused arguments, traffic in both, a partition clean, a port's
// default partition and hint set and cleared); each
// maintenance scope (range clean and invalidate, set and way clean-and-invalidate of a whole
// set through the command queue, way-mask clean-and-invalidate, whole-cache clean, SYNC);
// scratchpad moves (ways with dirty lines enter the scratchpad through the driver's drain
// sequence, scratchpad traffic, the ways return to partition 0); an injected uncorrectable
// data error handled by the example's interrupt handler (irq_err_o rises, the handler reads
// the record, irq_err_o falls); the performance counters read out by the driver.
class axl_test_sw_driver extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h0340_0000;  // byte address 0xD0_0000_0000
  localparam longint WinBase = 64'h4000_0000;  // where the driver sees the register window
  localparam int N = 16;  // lines per region
  // Region of the PMU read-out: lines and a page that no earlier step touches. The set/way and
  // scratchpad steps write every way of one set (lines_of_set: a region plus multiples of the
  // sets times banks, up to region(67) on Gateway), and such writes, with the normal hint,
  // train the prefetcher in their page; on the smoke point they reach region(10).
  localparam int PmuRegion = 128;
  localparam int IrqCycles = 2000;  // irq_err_o rises within this after the record
  // Driver return codes (sw/axl_l2c.h)
  localparam int RcOk = 0;
  localparam int RcEinval = -2;
  // Register offsets and values of the registers document
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegCfg0 = 12'h008;
  localparam bit [11:0] RegPortUser0 = 12'h060;
  localparam bit [31:0] IdValue = 32'h4158_4C32;
  localparam bit [31:0] VersionValue = 32'h0001_0000;  // release 1.0
  // IRQ_ENABLE bits the example sets: ERR_UNCORR, CE_THRESH, ERR_OVF
  localparam bit [31:0] ExampleIrqEnable = 32'h0000_0032;
  // PMU events (registers document, "Performance counters")
  localparam longint EvCycles = 1;
  localparam longint EvRdHit = 2;
  localparam longint EvRdMiss = 3;
  localparam longint EvWrMiss = 5;

  int n_access;  // register accesses the driver made
  int n_narrow;  // of them, not 32 bits wide or not word aligned

  function new(axl_env_cfg cfg);
    super.new("sw_driver", cfg);
    axuser   = user_no_prefetch();
    n_access = 0;
    n_narrow = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 100;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  function bit [33:0] region(int r);
    return Base + 34'(r * 256);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bridge
  // ------------------------------------------------------------------------------------------
  // Runs step `step` of the bridge to its end, each register access on the APB; returns the
  // step's return value.
  task sw(string step, output int rc, input longint a0 = 0, input longint a1 = 0,
          input longint a2 = 0, input longint a3 = 0);
    int rdata;
    int addr;
    int bytes;
    int wdata;
    bit write;
    bit err;
    bit [31:0] d;
    bit [3:0] strb;
    bit [1:0] lane;
    if (axl_sw_start(step, a0, a1, a2, a3) != 0) begin
      fail($sformatf("bridge: step %s not started", step));
      rc = -100;
      return;
    end
    rdata = 0;
    while (axl_sw_next(
        rdata, addr, bytes, wdata, write
    ) != 0) begin
      n_access++;
      rdata = 0;
      if (addr < 0 || addr >= 4096) begin
        fail($sformatf("step %s: access at window offset %h, outside the 4 KiB window", step, addr
             ));
        continue;
      end
      lane = 2'(addr);
      if (bytes != 4 || lane != 0) begin
        n_narrow++;
        if (n_narrow <= 4) begin
          fail($sformatf(
               "step %s: %0d-byte %s at offset %h; the driver makes 32-bit accesses",
               step,
               bytes,
               write ? "write" : "read",
               addr
               ));
        end
      end
      if (!(bytes inside {1, 2, 4})) continue;
      // A byte or halfword access is carried as a CPU's bus bridge would: PADDR as issued,
      // the lanes of its bytes in PSTRB and PWDATA, the read data taken from its lanes.
      strb = 4'(((1 << bytes) - 1) << lane);
      if (write) begin
        apb.write_strb(12'(addr), 32'(wdata) << (8 * lane), strb, err);
      end else begin
        apb.read(12'(addr), d, err);
        rdata = int'(d >> (8 * lane));
      end
      if (err) begin
        fail($sformatf(
             "step %s: %s of offset %h (%0d bytes) answered PSLVERR",
             step,
             write ? "write" : "read",
             addr,
             bytes
             ));
      end
    end
    rc = axl_sw_rc();
  endtask

  task sw_expect(string step, int exp, longint a0 = 0, longint a1 = 0, longint a2 = 0,
                 longint a3 = 0);
    int rc;
    sw(step, rc, a0, a1, a2, a3);
    if (rc != exp)
      fail($sformatf("step %s(%0h, %0h, %0h): returned %0d, expected %0d", step, a0, a1, a2, rc, exp
           ));
  endtask

  function longint res(int i);
    return axl_sw_result(i);
  endfunction

  task expect_reg(bit [11:0] addr, bit [31:0] exp, string what);
    bit [31:0] d;
    reg_rd(addr, d);
    if (d != exp) fail($sformatf("%s (offset %h) reads %h, expected %h", what, addr, d, exp));
  endtask

  // ------------------------------------------------------------------------------------------
  // Traffic
  // ------------------------------------------------------------------------------------------
  task write_lines(bit [33:0] lo, int n, bit [2:0] part);
    axl_axi_txn t;
    for (int i = 0; i < n; i++) begin
      t = gen.line_write(i % int'(cfg.num_ports), lo + 34'(i), 6'(i % 8));
      t.user = {2'(axl_pkg::AXL_PF_NONE), part};
      submit(t);
    end
    env.wait_quiet();
  endtask

  task read_lines(bit [33:0] lo, int n, bit [2:0] part);
    axl_axi_txn t;
    for (int i = 0; i < n; i++) begin
      t = gen.line_read(i % int'(cfg.num_ports), lo + 34'(i), 6'(8 + i % 8));
      t.user = {2'(axl_pkg::AXL_PF_NONE), part};
      submit(t);
    end
    env.wait_quiet();
  endtask

  task read_list(bit [33:0] q[$]);
    axl_axi_txn t;
    foreach (q[i]) begin
      t = gen.line_read(i % int'(cfg.num_ports), q[i], 6'(8 + i % 8));
      t.user = axuser;
      submit(t);
    end
    env.wait_quiet();
  endtask

  // ------------------------------------------------------------------------------------------
  // Steps
  // ------------------------------------------------------------------------------------------
  virtual task body();
    apb_start();
    bring_up();
    note("bring-up done");
    partitions();
    note("partition moves done");
    maintenance();
    note("maintenance scopes done");
    scratchpad();
    note("scratchpad moves done");
    error_irq();
    note("error interrupt done");
    pmu();
    note("performance counters done");
  endtask

  task bring_up();
    int unsigned sets;
    sw_expect("init", RcOk, WinBase, 0);
    sets = cfg.cache_bytes / (64 * cfg.num_banks * cfg.num_ways);
    if (res(
            0
        ) != cfg.num_ports || res(
            1
        ) != cfg.num_banks || res(
            2
        ) != cfg.num_ways || res(
            3
        ) != cfg.num_parts || res(
            4
        ) != sets || res(
            5
        ) != cfg.cache_bytes || res(
            6
        ) != cfg.num_mshr || res(
            7
        ) != cfg.num_streams || res(
            8
        ) != cfg.pf_budget) begin
      fail($sformatf(
           "init geometry: ports %0d banks %0d ways %0d parts %0d sets %0d",
           res(
               0
           ),
           res(
               1
           ),
           res(
               2
           ),
           res(
               3
           ),
           res(
               4
           )
           ));
      fail($sformatf(
           "init geometry: bytes %0d MSHRs %0d streams %0d budget %0d",
           res(
               5
           ),
           res(
               6
           ),
           res(
               7
           ),
           res(
               8
           )
           ));
    end
    expect_reg(RegId, IdValue, "ID");
    expect_reg(RegVersion, VersionValue, "VERSION");
    expect_reg(RegIrqEnable, 32'd0, "IRQ_ENABLE after init with no interrupt");
    expect_reg(RegIrqStatus, 32'd0, "IRQ_STATUS after init");
  endtask

  task partitions();
    bit [15:0] lo;
    bit [15:0] hi;
    lo = 16'((32'(1) << (cfg.num_ways / 2)) - 1);
    hi = all_ways() & ~lo;
    sw_expect("part_ways", RcOk, 0, longint'(lo));
    sw_expect("part_ways", RcOk, 1, longint'(hi));
    expect_reg(RegPartWays0, {16'd0, lo}, "PART_WAYS0");
    expect_reg(RegPartWays0 + 12'd4, {16'd0, hi}, "PART_WAYS1");
    // Refused by the driver: no way, a partition beyond the configuration.
    sw_expect("part_ways", RcEinval, 0, 0);
    sw_expect("part_ways", RcEinval, longint'(cfg.num_parts), longint'(lo));
    expect_reg(RegPartWays0, {16'd0, lo}, "PART_WAYS0 after a refused call");
    // Traffic of both partitions, then a clean of partition 1 only.
    write_lines(region(0), N, 3'd0);
    write_lines(region(1), N, 3'd1);
    read_lines(region(0), N, 3'd0);
    read_lines(region(1), N, 3'd1);
    sw_expect("maint_part", RcOk, 0, 1);
    void'(check_dram_lines(region(1), region(1) + 34'(N - 1), "driver partition clean"));
    sw_expect("part_ways", RcOk, 0, longint'(all_ways()));
    sw_expect("part_ways", RcOk, 1, longint'(all_ways()));
    // Port default: partition 1, hint none, enabled, on the last port; then off again.
    sw_expect("port_user", RcOk, longint'(cfg.num_ports - 1), 1, 1, 1);
    expect_reg(RegPortUser0 + 12'(4 * (cfg.num_ports - 1)), 32'h8000_0009, "PORT_USER after set");
    sw_expect("port_user", RcEinval, longint'(cfg.num_ports), 1, 0, 0);
    sw_expect("port_user", RcOk, longint'(cfg.num_ports - 1), 0, 0, 0);
    expect_reg(RegPortUser0 + 12'(4 * (cfg.num_ports - 1)), 32'd0, "PORT_USER after clear");
  endtask

  task maintenance();
    bit [33:0] r;
    bit [33:0] q[$];
    int unsigned set;
    // Range clean of a middle part of a region.
    r = region(2);
    write_lines(r, N, 3'd0);
    sw_expect("maint_range", RcOk, 0, longint'({r + 34'(4), 6'd0}), longint'({r + 34'(N - 5), 6'd63
              }));
    void'(check_dram_lines(r + 34'(4), r + 34'(N - 5), "driver range clean"));
    // Range invalidate of clean lines whose DRAM content changes behind the cache: the reads
    // that follow return the new content.
    r = region(3);
    read_lines(r, N, 3'd0);
    for (int i = 0; i < N; i++) dram_poke_line(r + 34'(i));
    sw_expect("maint_range", RcOk, 1, longint'({r, 6'd0}), longint'({r + 34'(N - 1), 6'd63}));
    read_lines(r, N, 3'd0);
    // Set and way clean and invalidate of every way of one set of each bank.
    for (int b = 0; b < int'(cfg.num_banks); b++) begin
      set = $urandom_range(env.ref_mem.map.sets - 1, 0);
      lines_of_set(region(4), b, set, int'(cfg.num_ways), q);
      foreach (q[i]) submit(gen.line_write(i % int'(cfg.num_ports), q[i], 6'(i % 8)));
      env.wait_quiet();
      sw_expect("maint_setway", RcOk, 2, b, set);
      void'(check_dram_list(q, "driver set/way clean and invalidate"));
      foreach (q[i]) dram_poke_line(q[i]);
      read_list(q);
    end
    // Way-mask clean and invalidate of every way.
    r = region(5);
    write_lines(r, N, 3'd0);
    sw_expect("maint_ways", RcOk, 2, longint'(all_ways()));
    void'(check_dram_lines(r, r + 34'(N - 1), "driver way-mask clean and invalidate"));
    for (int i = 0; i < N; i++) dram_poke_line(r + 34'(i));
    read_lines(r, N, 3'd0);
    // Whole-cache clean.
    r = region(6);
    write_lines(r, N, 3'd0);
    sw_expect("maint_all", RcOk, 0);
    void'(check_dram_lines(r, r + 34'(N - 1), "driver whole-cache clean"));
    sw_expect("maint_sync", RcOk);
    // Refused by the driver: a range whose end lies before its start.
    sw_expect("maint_range", RcEinval, 0, longint'({r + 34'(1), 6'd0}), longint'({r, 6'd0}));
  endtask

  task scratchpad();
    bit [15:0] m;
    bit [33:0] dirty[$];
    bit [33:0] r;
    int unsigned n_sets;
    // The top way (two on eight or more ways) enters the scratchpad while dirty lines fill
    // every way of some sets.
    m = (cfg.num_ways >= 8) ? (16'h3 << (cfg.num_ways - 2)) : (16'h1 << (cfg.num_ways - 1));
    for (int b = 0; b < int'(cfg.num_banks); b++) begin
      lines_of_set(region(7), b, 3, int'(cfg.num_ways), dirty);
      foreach (dirty[i]) submit(gen.line_write(i % int'(cfg.num_ports), dirty[i], 6'(i % 8)));
    end
    r = region(8);
    write_lines(r, N, 3'd0);
    sw_expect("spm_set_ways", RcOk, longint'(m));
    env.ref_mem.map.spm_ways = m;
    expect_reg(RegSpmWays, {16'd0, m}, "SPM_WAYS after the driver's split");
    for (int p = 0; p < int'(cfg.num_parts); p++) begin
      expect_reg(RegPartWays0 + 12'(4 * p), {16'd0, all_ways() & ~m}, "PART_WAYS during split");
    end
    // Scratchpad slots written and read; cacheable lines read back (scoreboard: a dirty line of
    // a drained way was written back).
    n_sets = (env.ref_mem.map.sets < 8) ? env.ref_mem.map.sets : 8;
    for (int b = 0; b < int'(cfg.num_banks); b++) begin
      for (int s = 0; s < int'(n_sets); s++) begin
        submit(gen.line_write(s % int'(cfg.num_ports), spm_line(0, b, s), 6'd9));
      end
    end
    env.wait_quiet();
    for (int b = 0; b < int'(cfg.num_banks); b++) begin
      for (int s = 0; s < int'(n_sets); s++) begin
        submit(gen.line_read(s % int'(cfg.num_ports), spm_line(0, b, s), 6'd10));
      end
    end
    env.wait_quiet();
    read_lines(r, N, 3'd0);
    read_list(dirty);
    // The ways return: partition 0 gets them back.
    sw_expect("spm_set_ways", RcOk, 0);
    env.ref_mem.map.spm_ways = '0;
    env.ref_mem.forget_window();
    expect_reg(RegSpmWays, 32'd0, "SPM_WAYS after the ways returned");
    expect_reg(RegPartWays0, {16'd0, all_ways()}, "PART_WAYS0 after the ways returned");
    // Refused: every way to the scratchpad.
    sw_expect("spm_set_ways", RcEinval, longint'(all_ways()));
    read_lines(r, N, 3'd0);
  endtask

  task error_irq();
    bit [33:0] l;
    int unsigned b;
    int waited;
    int unsigned word;
    sw_expect("err_setup", RcOk, WinBase);
    expect_reg(RegIrqEnable, ExampleIrqEnable, "IRQ_ENABLE after the example's set-up");
    l = region(9);
    b = env.ref_mem.map.bank_of(l);
    word = 2;
    write_bytes(0, l, 0, 64);
    // Two adjacent bits of word 2, carried by the next data-array write of the bank.
    sw_expect("inject", RcOk, b, word, 9, 1);
    write_bytes(0, l, 0, 64);
    inj_wait();
    model_poison(l, word);
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o high before the error was found");
    read_expect(0, l, 8'(1 << word), "driver-injected double-bit error");
    waited = 0;
    while (ctrl.irq_err !== 1'b1 && waited < IrqCycles) begin
      ctrl.wait_cycles(1);
      waited++;
    end
    if (ctrl.irq_err !== 1'b1) begin
      fail($sformatf("irq_err_o did not rise within %0d cycles of the error", IrqCycles));
    end
    // The example's interrupt handler.
    sw_expect("irq_err", RcOk);
    if (res(1) < 1 || res(3) < 1 || res(4) != longint'({l, 6'd0})) begin
      fail($sformatf(
           "example handler: %0d uncorrected, %0d poisoned lines, first %h, not %h",
           res(
               1
           ),
           res(
               3
           ),
           res(
               4
           ),
           {
             l, 6'd0
           }
           ));
    end
    if (res(2) != 0) fail($sformatf("example handler: %0d records lost", res(2)));
    begin
      bit [31:0] st;
      reg_rd(RegErrStatus, st);
      if (st[0] || st[14:12] != 0) fail($sformatf("ERR_STATUS %h after the handler", st));
    end
    // The level interrupt falls once its status bits are clear (APB to core crossing).
    ctrl.wait_cycles(16);
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o still high after the handler");
  endtask

  task pmu();
    bit [33:0] r;
    longint t0;
    longint t1;
    r = region(PmuRegion);
    sw_expect("pmu_start", RcOk, EvRdMiss, EvRdHit, EvCycles, EvWrMiss);
    t0 = ctrl.cycle;
    read_lines(r, N, 3'd0);
    read_lines(r, N, 3'd0);
    t1 = ctrl.cycle;
    sw_expect("pmu_read", RcOk);
    // Each whole-line read is one line request of one bank: N misses, then N hits.
    if (res(0) != N) fail($sformatf("PMU read misses %0d, expected %0d", res(0), N));
    if (res(1) != N) fail($sformatf("PMU read hits %0d, expected %0d", res(1), N));
    // The counters run from the PMU_CTRL write before t0 to the one after t1.
    if (res(2) + 8 < t1 - t0 || res(2) > t1 - t0 + 20000) begin
      fail($sformatf("PMU cycles %0d over a window of %0d core cycles", res(2), t1 - t0));
    end
    if (res(3) != 0) fail($sformatf("PMU write misses %0d, expected 0", res(3)));
    if (res(4) != 0) fail($sformatf("PMU overflow flags %b", res(4)));
    if (res(8) < N) fail($sformatf("PMU_OCC0 %0d below the %0d lines just read", res(8), N));
  endtask

  virtual function void check();
    if (n_access == 0) fail("the driver made no register access");
    $display("%s: %0d register accesses by the driver, %0d not 32-bit aligned", name, n_access,
             n_narrow);
  endfunction

endclass
