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
// the record, irq_err_o falls); the example's handling of the other uncorrected kinds (a tag
// lost, kind 7; a dirty line written back poisoned, kind 4; its poisoned refill, kind 6: see
// err_kinds); the performance counters read out by the driver.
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

  // Hook logs of the bridge (step hook_log)
  localparam int LogPoison = 0;
  localparam int LogMemory = 1;
  localparam int LogLost = 2;
  // Error kinds (registers document, "Error handling")
  localparam bit [2:0] KindDataUncorr = 3'd3;
  localparam bit [2:0] KindWbUncorr = 3'd4;
  localparam bit [2:0] KindMemRead = 3'd6;
  localparam bit [2:0] KindTagLost = 3'd7;

  // A record the driver's software released, as its register reads showed it: ERR_STATUS read
  // with V = 1, the ERR_ADDR_LO/HI and ERR_MISC reads after it, then the write of V = 1.
  typedef struct {
    bit [2:0]  kind;
    bit        ue;
    bit [33:0] line;
    bit [3:0]  way;
    bit [1:0]  bank;
  } sw_rec_t;

  int n_access;  // register accesses the driver made
  int n_narrow;  // of them, not 32 bits wide or not word aligned
  sw_rec_t sw_recs[$];  // records released by the driver's software, in order
  bit [31:0] seen_status;  // last ERR_STATUS, ERR_ADDR_LO/HI and ERR_MISC read by a step
  bit [31:0] seen_lo;
  bit [31:0] seen_hi;
  bit [31:0] seen_misc;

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
      if (bytes == 4) observe_record(12'(addr), write, write ? 32'(wdata) : d);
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

  // Follows the error record queue through the step's register accesses (registers document,
  // "Error handling", step 2): the record shown while V = 1 is released by writing V = 1.
  function void observe_record(bit [11:0] addr, bit write, bit [31:0] d);
    sw_rec_t r;
    if (!write) begin
      case (addr)
        RegErrStatus: seen_status = d;
        RegErrAddrLo: seen_lo = d;
        RegErrAddrHi: seen_hi = d;
        RegErrMisc: seen_misc = d;
        default: ;
      endcase
    end else if (addr == RegErrStatus && d[0] && seen_status[0]) begin
      r.kind = seen_status[6:4];
      r.ue   = seen_status[2];
      r.line = {seen_hi[7:0], seen_lo[31:6]};
      r.way  = seen_misc[15:12];
      r.bank = seen_misc[17:16];
      sw_recs.push_back(r);
      seen_status = '0;
    end
  endfunction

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
    err_kinds();
    note("uncorrected error kinds done");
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

  // ------------------------------------------------------------------------------------------
  // Uncorrected error kinds handled by the example (registers document, "Error handling", step
  // 2), each raised by a directed sequence whose records follow from the specification.
  // - Kind 7. Bank document, "Errors": a double-bit tag error makes the way invalid for the
  //   lookup and is reported with the set in the low bits of the line field and the way, at
  //   every lookup of the set until the way is written again. Partition 0 gets one way W, so
  //   that a read installs a clean line of set S in (S, W). A double-bit tag injection armed
  //   AT_SETWAY at (S, W) is then carried by an 8-byte write hit, whose tag write makes the line
  //   dirty. (Armed before a miss, the flip need not reach the installed entry: the miss may
  //   write the way more than once, and a later write encodes the entry afresh.) The next read
  //   of the line finds the entry uncorrectable, misses and answers OKAY with memory's data:
  //   the written bytes are lost (the model's lost-line rule, reload_lines). Its refill writes
  //   the way again, and a further read finds the line. The example must pass exactly that
  //   bank, set and way to axl_l2c_example_report_lost, once, keep no poisoned line and make no
  //   memory report.
  // - Kind 4. Bank document, "Errors", eviction: a dirty victim with uncorrectable words is
  //   pushed with them poisoned and raises AXL_ERR_WB_UNCORR. A whole-line write installs a
  //   dirty line in (S1, W); a double-bit data injection at (S1, W) is carried by a second
  //   whole-line write (a hit); a read of another line of the set evicts it (one-way
  //   partition). The example must pass the line address and kind 4 to
  //   axl_l2c_example_report_memory, once, and must not keep the line as poisoned: the cache
  //   no longer holds it.
  // - Kind 6. The poison comes back with the refill (architecture, "Poison and error
  //   containment"): a read of the line answers SLVERR on the poisoned word's beats and the
  //   example must now keep the line as poisoned; a further read must not add it twice.
  // Every record the handler released (seen on the APB) is handled by its kind: one lost report
  // per kind 7 record, one memory report per kind 4 record, one uncorrected count per record.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned KindWay = 1;  // the one way of partition 0
  localparam int unsigned TagBit = 2;  // tag codeword bits 2 and 3 flipped
  localparam int unsigned DataWord = 5;  // data word 5, codeword bits 20 and 21 flipped
  localparam int unsigned DataBit = 20;

  // Example state and hook log counts before a step.
  longint st_uncorr;
  longint st_npois;
  longint st_wb;
  longint st_tag;
  longint n_log[3];
  int rec_first;  // first record of sw_recs released by the last handler call

  task snapshot();
    sw_expect("example_state", RcOk, 0);
    st_uncorr = res(1);
    st_npois  = res(3);
    st_wb     = res(12);
    st_tag    = res(14);
    for (int k = 0; k < 3; k++) begin
      sw_expect("hook_log", RcOk, k, 0);
      n_log[k] = res(0);
    end
  endtask

  // Calls of log `which` since the snapshot.
  task log_new(int which, output longint n);
    sw_expect("hook_log", RcOk, which, n_log[which]);
    n = res(0) - n_log[which];
  endtask

  // Waits for irq_err_o, runs the example's handler (rec_first: its first released record),
  // and checks that the interrupt falls.
  task handle(string what);
    int waited;
    waited = 0;
    while (ctrl.irq_err !== 1'b1 && waited < IrqCycles) begin
      ctrl.wait_cycles(1);
      waited++;
    end
    if (ctrl.irq_err !== 1'b1) fail($sformatf("%s: irq_err_o did not rise", what));
    rec_first = sw_recs.size();
    sw_expect("irq_err", RcOk);
    for (int i = rec_first; i < sw_recs.size(); i++) begin
      note($sformatf(
           "%s: record released: kind %0d ue %0d line %h bank %0d way %0d",
           what,
           sw_recs[i].kind,
           sw_recs[i].ue,
           sw_recs[i].line,
           sw_recs[i].bank,
           sw_recs[i].way
           ));
    end
    if (res(1) - st_uncorr != longint'(count_recs(1'b1, 3'd0, 1'b0))) begin
      fail($sformatf(
           "%s: uncorrected count went from %0d to %0d over %0d uncorrected records",
           what,
           st_uncorr,
           res(
               1
           ),
           count_recs(
               1'b1, 3'd0, 1'b0
           )
           ));
    end
    ctrl.wait_cycles(16);
    if (ctrl.irq_err !== 1'b0) fail($sformatf("%s: irq_err_o still high after the handler", what));
  endtask

  // Records released by the last handler call: uncorrected ones (ue), of `kind` if by_kind.
  function int count_recs(bit ue, bit [2:0] kind, bit by_kind);
    int n;
    n = 0;
    for (int i = rec_first; i < sw_recs.size(); i++) begin
      if (sw_recs[i].ue == ue && (!by_kind || sw_recs[i].kind == kind)) n++;
    end
    return n;
  endfunction

  // Whether the example's poisoned list holds line `l` (byte address), and how many times.
  task poisoned_count(bit [33:0] l, output int n);
    longint total;
    n = 0;
    sw_expect("example_state", RcOk, 0);
    total = res(3);
    for (longint f = 0; f < total; f += 8) begin
      sw_expect("example_state", RcOk, f);
      for (longint i = f; i < total && i < f + 8; i++) begin
        if (res(4 + int'(i - f)) == longint'({l, 6'd0})) n++;
      end
    end
  endtask

  // The first line from `from` on whose bank and set differ from those of every line of `avoid`
  // (and whose set is `set`, unless set < 0).
  function bit [33:0] line_apart(bit [33:0] from, bit [33:0] avoid[$], int set = -1);
    axl_ref_map m;
    bit [33:0] l;
    bit clash;
    m = env.ref_mem.map;
    l = from;
    do begin
      clash = set >= 0 && m.set_of(l) != set;
      foreach (avoid[i]) begin
        if (m.bank_of(l) == m.bank_of(avoid[i]) && m.set_of(l) == m.set_of(avoid[i])) begin
          clash = 1'b1;
        end
      end
      if (clash) l++;
    end while (clash);
    return l;
  endfunction

  task err_kinds();
    bit [33:0] avoid[$];
    bit [33:0] lt;
    bit [33:0] lw;
    bit [33:0] q[$];
    axl_ref_map m;
    m = env.ref_mem.map;
    avoid.push_back(region(9));  // the poisoned line of error_irq stays in its set
    // The last set (every set-index bit one), so that a set taken from the wrong bits shows.
    lt = line_apart(region(100), avoid, int'(m.sets) - 1);
    avoid.push_back(lt);
    lw = line_apart(lt + 34'd1, avoid);
    sw_expect("part_ways", RcOk, 0, longint'(16'(1) << KindWay));
    wait_drain();
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o high before the error kinds");
    kind_tag_lost(lt, m.bank_of(lt), m.set_of(lt));
    lines_of_set(lw + 34'd1, m.bank_of(lw), m.set_of(lw), 1, q);
    kind_wb_poison(lw, q[0]);
    sw_expect("part_ways", RcOk, 0, longint'(all_ways()));
    wait_drain();
  endtask

  task kind_tag_lost(bit [33:0] l, int unsigned b, int unsigned s);
    longint n;
    int n_rec;
    int np;
    snapshot();
    read_expect(0, l, 8'h00, "install of a clean line in the one way");
    sw_expect("inject_at", RcOk, b, s, KindWay, longint'((TagBit << 16) | 3));
    write_bytes(0, l, 8, 8);
    inj_wait();
    // The dirty line is lost at the next lookup: reads answer memory's data.
    env.ref_mem.reload_lines(l, l);
    ctrl.wait_cycles(16);
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o high before the lost tag was looked up");
    read_expect(0, l, 8'h00, "read of a line whose tag entry is uncorrectable");
    handle("tag lost");
    n_rec = count_recs(1'b1, KindTagLost, 1'b1);
    // The bank's records (the specification's fields), then the example's reports of them.
    if (n_rec != 1) begin
      fail($sformatf("tag lost: %0d records of kind 7 released, expected 1", n_rec));
    end
    for (int i = rec_first; i < sw_recs.size(); i++) begin
      if (sw_recs[i].kind == KindTagLost &&
          (sw_recs[i].bank != 2'(b) || sw_recs[i].way != 4'(KindWay) ||
           (sw_recs[i].line & ((34'd1 << m_set_w()) - 1)) != 34'(s))) begin
        fail($sformatf(
             "tag lost: record line %h bank %0d way %0d, expected set %0d bank %0d way %0d",
             sw_recs[i].line,
             sw_recs[i].bank,
             sw_recs[i].way,
             s,
             b,
             KindWay
             ));
      end
    end
    log_new(LogLost, n);
    if (n != 1) begin
      fail($sformatf(
           "example: %0d lost-line reports of bank %0d set %0d way %0d, expected 1 (%0d records)",
           n,
           b,
           s,
           KindWay,
           n_rec
           ));
    end
    for (int k = 0; k < int'(n) && k < 5; k++) begin
      if (res(
              1 + 3 * k
          ) != longint'(b) || res(
              2 + 3 * k
          ) != longint'(s) || res(
              3 + 3 * k
          ) != longint'(KindWay)) begin
        fail($sformatf(
             "example: lost-line report of bank %0d set %0d way %0d, expected %0d, %0d, %0d",
             res(
                 1 + 3 * k
             ),
             res(
                 2 + 3 * k
             ),
             res(
                 3 + 3 * k
             ),
             b,
             s,
             KindWay
             ));
      end
    end
    sw_expect("example_state", RcOk, 0);
    if (res(14) - st_tag != longint'(n_rec)) begin
      fail($sformatf("example: tag_lost count up by %0d over %0d records", res(14) - st_tag, n_rec
           ));
    end
    if (res(3) != st_npois) fail("example: a lost tag added a poisoned line");
    log_new(LogMemory, n);
    if (n != 0) fail($sformatf("example: %0d memory reports for a lost tag", n));
    // The refill wrote the way: the line is found again and no record follows.
    read_expect(0, l, 8'h00, "read after the refill of a lost line");
    ctrl.wait_cycles(50);
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o high after a read of the refilled lost line");
    poisoned_count(l, np);
    if (np != 0) fail("example: the line of a lost tag is in the poisoned list");
  endtask

  task kind_wb_poison(bit [33:0] l, bit [33:0] other);
    axl_ref_map m;
    longint n;
    int n_rec;
    int np;
    m = env.ref_mem.map;
    snapshot();
    write_bytes(0, l, 0, 64);
    sw_expect("inject_at", RcOk, m.bank_of(l), m.set_of(l), KindWay,
              longint'((DataBit << 16) | (DataWord << 8) | 2));
    write_bytes(0, l, 0, 64);
    inj_wait();
    model_poison(l, DataWord);
    ctrl.wait_cycles(16);
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o high before the poisoned line was evicted");
    read_expect(0, other, 8'h00, "read that evicts the poisoned dirty line");
    handle("write-back of a poisoned line");
    n_rec = 0;
    for (int i = rec_first; i < sw_recs.size(); i++) begin
      if (sw_recs[i].kind == KindWbUncorr) begin
        n_rec++;
        if (sw_recs[i].line != l) begin
          fail($sformatf("write-back: kind 4 record of line %h, expected %h", sw_recs[i].line, l));
        end
      end
    end
    if (n_rec != 1) begin
      fail($sformatf("write-back: %0d records of kind 4 released, expected 1", n_rec));
    end
    log_new(LogMemory, n);
    if (n != 1 || res(1) != longint'({l, 6'd0}) || res(2) != longint'(KindWbUncorr)) begin
      fail($sformatf(
           "example: %0d memory reports (first: line %h kind %0d), expected one: %h, 4",
           n,
           res(
               1
           ),
           res(
               2
           ),
           {
             l, 6'd0
           }
           ));
    end
    poisoned_count(l, np);
    if (np != 0) fail($sformatf("example: evicted line %h kept as poisoned in the cache", l));
    sw_expect("example_state", RcOk, 0);
    if (res(3) != st_npois) begin
      fail($sformatf("example: poisoned lines %0d after a write-back, %0d before", res(3), st_npois
           ));
    end
    if (res(12) - st_wb != longint'(n_rec)) begin
      fail($sformatf("example: wb_poisoned up by %0d over %0d records", res(12) - st_wb, n_rec));
    end
    log_new(LogLost, n);
    if (n != 0) fail($sformatf("example: %0d lost-line reports for a write-back", n));
    // The refill brings the poison back: the line is in the cache poisoned again.
    snapshot();
    read_expect(0, l, 8'(1 << DataWord), "refill of the line written back poisoned");
    handle("poisoned refill");
    if (count_recs(1'b1, KindMemRead, 1'b1) + count_recs(1'b1, KindDataUncorr, 1'b1) == 0) begin
      fail("poisoned refill: no record of kind 6 or 3 released");
    end
    poisoned_count(l, np);
    if (np != 1) begin
      fail($sformatf("example: refilled poisoned line %h in the poisoned list %0d times", l, np));
    end
    log_new(LogMemory, n);
    if (n != 0) fail($sformatf("example: %0d memory reports for a poisoned refill", n));
    // Read again: a poisoned line is kept once.
    snapshot();
    read_expect(0, l, 8'(1 << DataWord), "second read of the poisoned line");
    handle("poisoned read");
    poisoned_count(l, np);
    if (np != 1) fail($sformatf("example: poisoned line %h kept %0d times", l, np));
  endtask

  function int unsigned m_set_w();
    return env.ref_mem.map.set_w;
  endfunction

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
