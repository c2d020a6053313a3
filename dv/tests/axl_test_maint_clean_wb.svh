// maint_clean_wb: a maintenance command completes only after the write-backs it must cover have
// reached memory (architecture, "Maintenance barrier and way-mask commands": every command with
// line requests, set and way included, ends with the barrier; a clean by address of a present
// line is answered only after every write-back of that line accepted before it is acknowledged;
// maintenance document: software sees the cleaned data in DRAM once DONE_COUNT has advanced).
//
// The DRAM model takes write data slowly (W ready in one cycle of WReadyPct percent, B delayed
// at random), so that each write-back takes several hundred cycles from its push to its B while
// reads stay fast. The test writes an 8-byte value that differs in every byte from the DRAM's
// content, and watches the DRAM model's memory, which the model updates when it presents the
// write's B: the cycle at which the value appears there is the write-back's completion. Each
// command's completion is the first read of MNT_STATUS whose DONE_COUNT includes it (at or after
// the real completion), and must come at or after that cycle.
// 1. Set/way barrier: a dirty line is evicted by reads of its set (its write-back in flight, not
//    yet in the DRAM model, checked); a set/way CLEAN of that set then completes only after the
//    write-back is in memory. The line is written and its set read while PART_WAYS0 holds the
//    set's last way alone, so that the first read must take that way and evict the line: with
//    every way allowed, tree pseudo-LRU under concurrent misses does not promise to evict a
//    given line within a fixed number of misses of its set.
// 2. A set/way CLEAN of every way of a dirty line's set, then a CLEAN_INVAL by address of the
//    line: the last command completes only after the line's write-back; the line read back
//    (scoreboard) holds the value. The line is allocated in the set's last way (PART_WAYS0 of
//    the test's partition holds that way alone while it is written; registers document,
//    "Partition change"), so that the CLEAN of its way is the last set/way command: the
//    commands of the other ways find nothing to write back and complete at once, and the
//    CLEAN_INVAL enters the four-command queue while the write-back is in flight. With the
//    line in a way cleaned early, the queue (full with eight ways) holds the CLEAN_INVAL back
//    until that write-back is in memory, and the case is not reached.
// 3. Two cleans of one dirty line in a row, by address and by set and way: the younger completes
//    only after the write-back that the older pushed.
// A case whose write-back reached memory before the command was issued is not counted; each
// case must be reached at least once. Trial k of each case uses bank (3 k) mod NumBanks, so that
// both manager ports and several banks are reached where the configuration has them.
class axl_test_maint_clean_wb extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h02A0_0000;
  localparam int WReadyPct = 1;
  localparam int Trials = 3;
  localparam longint WbWait = 100_000;  // cycles a write-back may take to reach memory

  int n_reached[3];
  int n_line;
  bit [15:0] base_cnt;
  longint t_wb;  // cycle at which the watched write-back reached the DRAM model
  bit watching;  // watch() runs

  function new(axl_env_cfg cfg);
    super.new("maint_clean_wb", cfg);
    axuser = user_no_prefetch();
    n_line = 0;
    foreach (n_reached[i]) n_reached[i] = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 8;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    foreach (env.dram[m]) begin
      env.dram[m].w_ready_pct = WReadyPct;
      env.dram[m].b_gap_pct   = 98;
    end
  endfunction

  // Bank of trial k.
  function int unsigned bank_of_trial(int trial);
    return (3 * trial) % cfg.num_banks;
  endfunction

  // A fresh line of bank `bank`, set `set` (address map, "Bank hash").
  function bit [33:0] fresh_line(int unsigned bank, int unsigned set);
    bit [33:0] q[$];
    lines_of_set(Base + 34'(n_line) * env.ref_mem.map.set_stride(), bank, set, 1, q);
    n_line += 1;
    return q[0];
  endfunction

  function bit [63:0] dram_word(bit [39:0] a);
    bit [63:0] v;
    for (int b = 0; b < 8; b++) v[8*b+:8] = axl_dram_model::read_byte(a + 40'(b));
    return v;
  endfunction

  // Writes an 8-byte value differing from the DRAM's in every byte to word 0 of `l`; returns it.
  task dirty(int p, bit [33:0] l, output bit [63:0] v);
    axl_axi_txn t;
    v = dram_word({l, 6'd0}) ^ 64'hA5A5_A5A5_A5A5_A5A5;
    t = gen.make(AXL_TXN_WRITE, p, {l, 6'd0}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd4);
    t.user = axuser;
    t.wdata[0] = 128'(v);
    do_txn(t);
    if (t.bresp != axl_pkg::AXL_RESP_OKAY)
      fail($sformatf("write %s answered %0d", t.sprint(), t.bresp));
  endtask

  // Sets t_wb to the cycle at which word 0 of `l` holds `v` in the DRAM model (-1: not within
  // WbWait).
  task watch(bit [33:0] l, bit [63:0] v);
    longint t0;
    t0 = ctrl.cycle;
    t_wb = -1;
    watching = 1'b1;
    while (ctrl.cycle - t0 < WbWait) begin
      if (dram_word({l, 6'd0}) == v) begin
        t_wb = ctrl.cycle;
        break;
      end
      ctrl.wait_cycles(1);
    end
    watching = 1'b0;
  endtask

  // Waits for the end of watch() (a `wait fork` would also wait for the base's watchdog).
  task watch_end();
    while (watching) ctrl.wait_cycles(1);
  endtask

  // Only DONE_COUNT of MNT_STATUS is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  task cnt_begin();
    bit [31:0] st;
    reg_rd(RegMntStatus, st);
    base_cnt = st[31:16];
  endtask

  // Polls MNT_STATUS until DONE_COUNT has advanced by `n` since cnt_begin; returns the cycle.
  task wait_count(int n, output longint t);
    bit [31:0] st;
    longint t0;
    t0 = ctrl.cycle;
    forever begin
      reg_rd(RegMntStatus, st);
      if (16'(st[31:16] - base_cnt) >= 16'(n)) begin
        t = ctrl.cycle;
        return;
      end
      if (ctrl.cycle - t0 > WbWait) begin
        fail($sformatf("DONE_COUNT did not advance by %0d", n));
        t = ctrl.cycle;
        return;
      end
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  function void check_order(string what, longint t_cmd, longint tw);
    if (tw < 0) begin
      fail($sformatf("%s: the write-back never reached the DRAM model", what));
    end else if (t_cmd < tw) begin
      fail($sformatf(
           "%s: completion seen at cycle %0d, write-back in memory only at cycle %0d",
           what,
           t_cmd,
           tw
           ));
    end else begin
      note($sformatf(
           "%s: completion seen at cycle %0d, write-back in memory at %0d", what, t_cmd, tw));
    end
  endfunction

  // 1. Set/way CLEAN after the eviction of a dirty line of the set.
  task case_evict(int trial);
    bit [33:0] l;
    bit [33:0] q[$];
    bit [63:0] v;
    longint t_cmd;
    int unsigned set;
    int unsigned bank;
    bit [31:0] part_ways;
    set  = 5 + 7 * trial;
    bank = bank_of_trial(trial);
    l    = fresh_line(bank, set);
    reg_rd(RegPartWays0, part_ways);
    reg_wr(RegPartWays0, 32'(1) << (cfg.num_ways - 1));
    wait_drain();
    dirty(0, l, v);
    lines_of_set(l + env.ref_mem.map.set_stride(), bank, set, 2, q);
    foreach (q[i]) begin
      axl_axi_txn t;
      t = gen.line_read(i % int'(cfg.num_ports), q[i], 6'(16 + i % 8));
      t.user = axuser;
      submit(t);
    end
    env.wait_quiet();
    if (dram_word({l, 6'd0}) == v) begin
      note($sformatf("evict trial %0d: the write-back was already in memory", trial));
    end else begin
      n_reached[0]++;
      watching = 1'b1;
      fork
        watch(l, v);
      join_none
      cnt_begin();
      mnt_setway(MntClean, bank, set, trial % int'(cfg.num_ways));
      wait_count(1, t_cmd);
      watch_end();
      check_order($sformatf("set/way CLEAN after the eviction of line %h", l), t_cmd, t_wb);
    end
    reg_wr(RegPartWays0, part_ways);
    wait_drain();
  endtask

  // 2. Set/way CLEAN of every way of the set, then CLEAN_INVAL by address.
  task case_setway_inval(int trial);
    bit [33:0] l;
    bit [63:0] v;
    longint t_cmd;
    int unsigned set;
    axl_axi_txn r;
    bit [31:0] part_ways;
    int unsigned bank;
    set  = 6 + 7 * trial;
    bank = bank_of_trial(trial);
    l    = fresh_line(bank, set);
    reg_rd(RegPartWays0, part_ways);
    reg_wr(RegPartWays0, 32'(1) << (cfg.num_ways - 1));
    wait_drain();
    dirty(1 % int'(cfg.num_ports), l, v);
    reg_wr(RegPartWays0, part_ways);
    wait_drain();
    watching = 1'b1;
    fork
      watch(l, v);
    join_none
    cnt_begin();
    for (int w = 0; w < int'(cfg.num_ways); w++) mnt_setway(MntClean, bank, set, w);
    mnt_range(MntCleanInval, l, l);
    if (dram_word({l, 6'd0}) != v) n_reached[1]++;
    wait_count(int'(cfg.num_ways) + 1, t_cmd);
    watch_end();
    check_order($sformatf("set/way CLEANs and CLEAN_INVAL by address of line %h", l), t_cmd, t_wb);
    r = gen.line_read(0, l, 6'd3);
    r.user = axuser;
    do_txn(r);
  endtask

  // 3. Two cleans of one dirty line in a row (by address, then by set and way).
  task case_two_cleans(int trial, bit setway);
    bit [33:0] l;
    bit [63:0] v;
    longint t_cmd;
    int unsigned set;
    int unsigned bank;
    set  = 7 + 7 * trial;
    bank = bank_of_trial(trial);
    l    = fresh_line(bank, set);
    dirty(0, l, v);
    watching = 1'b1;
    fork
      watch(l, v);
    join_none
    cnt_begin();
    if (setway) begin
      for (int k = 0; k < 2; k++) begin
        for (int w = 0; w < int'(cfg.num_ways); w++) mnt_setway(MntClean, bank, set, w);
      end
    end else begin
      mnt_range(MntClean, l, l);
      mnt_range(MntClean, l, l);
    end
    if (dram_word({l, 6'd0}) != v) n_reached[2]++;
    wait_count(setway ? 2 * int'(cfg.num_ways) : 2, t_cmd);
    watch_end();
    check_order($sformatf("two %s CLEANs of line %h", setway ? "set/way" : "address", l), t_cmd,
                t_wb);
  endtask

  virtual task body();
    apb_start();
    for (int k = 0; k < Trials; k++) case_evict(k);
    for (int k = 0; k < Trials; k++) case_setway_inval(k);
    for (int k = 0; k < Trials; k++) case_two_cleans(k, k % 2 == 1);
    note($sformatf(
         "cases reached: eviction %0d, set/way then by address %0d, two cleans %0d",
         n_reached[0],
         n_reached[1],
         n_reached[2]
         ));
    foreach (n_reached[i]) if (n_reached[i] == 0) fail($sformatf("case %0d never reached", i + 1));
  endtask

endclass
