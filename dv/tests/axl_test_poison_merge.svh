// poison_merge: one poison rule on every write path (architecture, "Poison and error
// containment" and the error table: a word marked poisoned reads SLVERR until its line is
// invalidated; a partial write leaves it poisoned). The same two partial writes, with strobes
// 0x8b and 0xf5 on one poisoned 64-bit word (together, but neither alone, they cover the
// word), must leave the word poisoned whether each is performed on a hit or both are merged
// into an MSHR before its fill installs the line.
//
// 1. Hit path: a resident line gets an uncorrectable error in word w (register-armed double-bit
//    injection carried by a whole-line write); a read answers SLVERR on that word's beat only;
//    the 0x8b write and then the 0xf5 write hit the line (each answered OKAY); the read again
//    answers SLVERR on that beat only.
// 2. MSHR path: a line not in the cache has word w poisoned in the DRAM model (returned on
//    RUSER by its refill); with a long memory latency, the 0x8b write allocates the line's MSHR
//    (a partial write needs the refill) and the 0xf5 write follows at once and merges into it
//    (bank document: writes merge into an MSHR that has no read target); both are acknowledged
//    before the fill (checked: both B within half the memory latency, else the case was not
//    reached; the test fails when no case is); a read after the install answers SLVERR on that
//    word's beat only.
// The scoreboard checks the data of every other beat against the reference model.
class axl_test_poison_merge extends axl_test_ras_base;

  localparam bit [33:0] HitBase = 34'h0274_0000;
  localparam bit [33:0] MissBase = 34'h0278_0000;
  localparam int SlowLat = 400;  // memory latency of the MSHR path, cycles

  int n_merged;  // MSHR cases in which both writes were acknowledged before the fill

  function new(axl_env_cfg cfg);
    super.new("poison_merge", cfg);
    // No access trains the prefetcher: the armed injection must land in the line under test,
    // and no prefetch may install a line of the MSHR path early.
    axuser   = user_no_prefetch();
    n_merged = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 10;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  // One 8-byte beat to word w of line l with the word's strobes `s` (AWSIZE 3).
  function axl_axi_txn word_write(int p, bit [33:0] l, int unsigned w, bit [7:0] s);
    axl_axi_txn  t;
    int unsigned lane;
    t = gen.make(AXL_TXN_WRITE, p, {l, 6'(8 * w)}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd5);
    t.user = axuser;
    lane = (8 * w) % cfg.port_bytes();
    t.wstrb[0] = 16'(s) << lane;
    return t;
  endfunction

  function void expect_okay(axl_axi_txn t, string what);
    if (t.bresp != axl_pkg::AXL_RESP_OKAY) begin
      fail($sformatf("%s: write %s answered %0d", what, t.sprint(), t.bresp));
    end
  endfunction

  task hit_case(int p, bit [33:0] l, int unsigned w);
    axl_axi_txn a;
    axl_axi_txn b;
    write_bytes(p, l, 0, 64);
    inj_arm(env.ref_mem.map.bank_of(l), w, 9 + 7 * w, 1'b1);
    write_bytes(p, l, 0, 64);
    inj_wait();
    model_poison(l, w);
    read_expect(p, l, 8'(1 << w), $sformatf("hit path: word %0d poisoned", w));
    a = word_write(p, l, w, 8'h8b);
    do_txn(a);
    expect_okay(a, "hit path: strobes 0x8b");
    b = word_write(p, l, w, 8'hf5);
    do_txn(b);
    expect_okay(b, "hit path: strobes 0xf5");
    read_expect(p, l, 8'(1 << w), $sformatf("hit path: word %0d after writes 0x8b and 0xf5", w));
  endtask

  task miss_case(int p, bit [33:0] l, int unsigned w);
    axl_axi_txn a;
    axl_axi_txn b;
    axl_dram_model::set_poison({l, 6'(8 * w)}, 1'b1);
    model_poison(l, w);
    foreach (env.dram[m]) begin
      env.dram[m].lat_min = SlowLat;
      env.dram[m].lat_max = SlowLat;
    end
    a = word_write(p, l, w, 8'h8b);
    submit(a);
    b = word_write(p, l, w, 8'hf5);
    submit(b);
    while (!a.done || !b.done) ctrl.wait_cycles(1);
    // Both B within half the memory latency of the first write's AW: long before the refill
    // that the first write's allocation asked for can have returned.
    if (a.t_done < a.t_addr + longint'(SlowLat / 2) && b.t_done < a.t_addr + longint'(SlowLat / 2))
      n_merged++;
    else
      note($sformatf(
           "line %h: a write was acknowledged late (B %0d, %0d; AW %0d)",
           l,
           a.t_done,
           b.t_done,
           a.t_addr
           ));
    ctrl.wait_cycles(SlowLat + 100);
    foreach (env.dram[m]) begin
      env.dram[m].lat_min = 10;
      env.dram[m].lat_max = 40;
    end
    expect_okay(a, "MSHR path: strobes 0x8b");
    expect_okay(b, "MSHR path: strobes 0xf5");
    read_expect(p, l, 8'(1 << w), $sformatf(
                "MSHR path: word %0d after writes 0x8b and 0xf5 merged before the fill", w));
  endtask

  virtual task body();
    int p;
    int n;
    apb_start();
    p = 0;
    n = 2 * int'(cfg.num_banks) + 2;
    for (int k = 0; k < n; k++) begin
      hit_case(p, HitBase + 34'(k * 3), (3 * k + 2) % 8);
      p = (p + 1) % int'(cfg.num_ports);
    end
    note("hit path checked");
    for (int k = 0; k < n; k++) begin
      miss_case(p, MissBase + 34'(k * 3), (5 * k + 1) % 8);
      p = (p + 1) % int'(cfg.num_ports);
    end
    note($sformatf("MSHR path: %0d of %0d cases merged both writes before the fill", n_merged, n));
    if (n_merged == 0) fail("MSHR path never reached: no case merged both writes before the fill");
  endtask

endclass
