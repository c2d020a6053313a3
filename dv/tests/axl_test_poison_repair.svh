// poison_repair: a full-line write repairs a poisoned line on every write path (architecture,
// "Poison and error containment": a full-line write, one line request with all 64 byte strobes,
// replaces the line like an invalidation followed by a new line and ends the poison of every
// word; it is the one write that clears poison and the way software repairs a line that it
// cannot invalidate; registers document, "Error handling": a record with UE = 1 means that the
// line is poisoned until invalidated; bank document, "Errors"). The full-line write replaces
// the line, so it answers OKAY (EXOKAY for a passing exclusive one) and queues no error record;
// later reads answer OKAY with its data (scoreboard) and queue no record.
//
// Cases, each on a line of its own set; bank, set, line, word w and codeword bits are drawn
// per seed, and the cacheable cases run twice:
// 1. Write hit: with PART_WAYS0 one way, a double-bit injection into word w (INJ_CTRL, the
//    bank's next data-array write) is carried by the full-line write that allocates line L;
//    PART_WAYS0 back to every way. A whole-line read answers SLVERR on word w's beat and queues
//    one record (kind 3, source 0, line L, word w); a full-line write, none; a read, none; a
//    read after L was evicted (written back without poison), none.
// 2. Exclusive: L poisoned as in 1; a whole-line exclusive read answers SLVERR on word w's beat
//    (one record kind 3); the matching exclusive full-line write passes (EXOKAY, no record).
// 3. Refill poison: word w of L is poisoned in the DRAM model (RUSER); a read miss answers
//    SLVERR on word w's beat and queues one record (kind 6, source 2, word w); then as 1.
// 4. MSHR merge: the same poison in memory and a slow memory; an 8-byte write of L allocates
//    its MSHR and a full-line write merges into it before the refill (both B within half the
//    memory latency, else the case was not reached; the test fails when no case is); the
//    install clears the refill's poison and reports no record (bank document, "Errors": the
//    FILL of an MSHR into which a full-line write merged reports no AXL_ERR_MEM_READ).
// 5. Full-line write miss of a line poisoned in memory: allocated without a refill, no record.
// 6. Scratchpad (one way, last): a scratchpad line poisoned by an injection carried by a
//    full-line write, repaired by a full-line write and, poisoned again, by an exclusive one.
class axl_test_poison_repair extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h0290_0000;
  localparam bit [39:0] SpmBase = 40'h64_0000_0000;
  localparam int SlowLat = 400;  // memory latency of the MSHR case, cycles
  localparam longint HalfLat = 200;  // SlowLat / 2
  localparam bit [7:0] SrcAccess = 8'h01;
  localparam bit [7:0] SrcFill = 8'h04;
  localparam bit [2:0] KindDataUncorr = 3'(axl_pkg::AXL_ERR_DATA_UNCORR);
  localparam bit [2:0] KindMemRead = 3'(axl_pkg::AXL_ERR_MEM_READ);

  int unsigned next_set;  // sets are used in turn, so that no case evicts another's line
  int port;
  int n_merged;  // MSHR cases in which both writes were acknowledged before the refill
  int n_mshr;

  function new(axl_env_cfg cfg);
    super.new("poison_repair", cfg);
    // No access trains the prefetcher: the armed injection must land in the line under test.
    axuser   = user_no_prefetch();
    n_merged = 0;
    n_mshr   = 0;
    port     = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 20;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  // A fresh cacheable line of a random bank in the next set; `bank` returns its bank.
  function bit [33:0] fresh_line(output int unsigned bank);
    bit [33:0] q[$];
    axl_ref_map m;
    int unsigned set;
    m   = env.ref_mem.map;
    set = next_set % m.sets;
    next_set++;
    bank = $urandom_range(cfg.num_banks - 1, 0);
    lines_of_set(Base + 34'($urandom_range(255, 0)) * m.set_stride(), bank, set, 1, q);
    return q[0];
  endfunction

  function int next_port();
    port = (port + 1) % int'(cfg.num_ports);
    return port;
  endfunction

  // Word w of line `l` poisoned by a double-bit injection carried by the full-line write that
  // allocates `l` into way `way` (PART_WAYS0 that way alone while it allocates).
  task poison_by_injection(int p, bit [33:0] l, int unsigned bank, int unsigned w,
                           int unsigned way);
    reg_wr(RegPartWays0, 32'(16'(1) << way));
    wait_drain();
    inj_arm(bank, w, $urandom_range(70, 0), 1'b1);
    write_bytes(p, l, 0, 64);
    inj_wait();
    model_poison(l, w);
    reg_wr(RegPartWays0, {16'd0, all_ways()});
    wait_drain();
    expect_no_recs($sformatf("line %h: the full-line write that carried the injection", l));
    read_expect(p, l, 8'(1 << w), $sformatf("line %h: word %0d injected", l, w));
    expect_recs($sformatf("line %h: read of the injected word %0d", l, w), KindDataUncorr,
                SrcAccess, bank, l, 0, int'(w), -1, 1, 1);
  endtask

  // The full-line write that repairs `l`, then a read: OKAY, no record at either.
  task repair(int p, bit [33:0] l, string what);
    write_bytes(p, l, 0, 64);
    expect_no_recs($sformatf("%s: line %h: the full-line write over the poisoned line", what, l));
    read_expect(p, l, 8'h00, $sformatf("%s: line %h after the full-line write", what, l));
    expect_no_recs($sformatf("%s: line %h: read after the full-line write", what, l));
  endtask

  // The exclusive whole-line read (poisoned word w answers SLVERR, one record kind 3) and the
  // matching exclusive full-line write, which must pass and queue nothing; then a read.
  task repair_excl(int p, bit [33:0] l, int unsigned bank, int unsigned w, string what);
    axl_axi_txn r;
    axl_axi_txn t;
    int lb;
    lb = int'(cfg.port_line_beats()) - 1;
    r = excl_read(p, {l, 6'd0}, lb, cfg.port_size(), 6'd12);
    r.user = axuser;
    do_txn(r);
    if (slverr_words(r) != slverr_expect(8'(1 << w))) begin
      fail($sformatf(
           "%s: exclusive read %s: SLVERR on words %b, expected word %0d",
           what,
           r.sprint(),
           slverr_words(
               r
           ),
           w
           ));
    end
    expect_recs($sformatf("%s: line %h: exclusive read of poisoned word %0d", what, l, w),
                KindDataUncorr, SrcAccess, bank, l, 0, int'(w), -1, 1, 1);
    t = excl_write(p, {l, 6'd0}, lb, cfg.port_size(), 6'd12);
    t.user = axuser;
    do_txn(t);
    if (t.bresp != axl_pkg::AXL_RESP_EXOKAY) begin
      fail($sformatf(
           "%s: exclusive full-line write %s answered %0d, expected EXOKAY",
           what,
           t.sprint(),
           t.bresp
           ));
    end
    expect_no_recs($sformatf("%s: line %h: the exclusive full-line write", what, l));
    read_expect(p, l, 8'h00, $sformatf("%s: line %h after the exclusive full-line write", what, l));
    expect_no_recs($sformatf("%s: line %h: read after the exclusive full-line write", what, l));
  endtask

  task case_hit();
    bit [33:0] l;
    int unsigned bank;
    int unsigned w;
    int p;
    l = fresh_line(bank);
    w = $urandom_range(7, 0);
    p = next_port();
    note($sformatf("write hit: line %h bank %0d word %0d", l, bank, w));
    poison_by_injection(p, l, bank, w, $urandom_range(cfg.num_ways - 1, 0));
    repair(p, l, "write hit");
    evict(p, l);
    expect_no_recs($sformatf("write hit: line %h: eviction of the repaired line", l));
    read_expect(p, l, 8'h00, $sformatf("write hit: line %h after its eviction", l));
    expect_no_recs($sformatf("write hit: line %h: read after its eviction", l));
  endtask

  task case_excl();
    bit [33:0] l;
    int unsigned bank;
    int unsigned w;
    int p;
    l = fresh_line(bank);
    w = $urandom_range(7, 0);
    p = next_port();
    note($sformatf("exclusive: line %h bank %0d word %0d", l, bank, w));
    poison_by_injection(p, l, bank, w, $urandom_range(cfg.num_ways - 1, 0));
    repair_excl(p, l, bank, w, "exclusive");
  endtask

  // Word w of `l` poisoned in memory (returned on RUSER by a refill of the line).
  function void poison_in_memory(bit [33:0] l, int unsigned w);
    axl_dram_model::set_poison({l, 6'(8 * w)}, 1'b1);
    model_poison(l, w);
  endfunction

  task case_refill();
    bit [33:0] l;
    int unsigned bank;
    int unsigned w;
    int p;
    l = fresh_line(bank);
    w = $urandom_range(7, 0);
    p = next_port();
    note($sformatf("refill poison: line %h bank %0d word %0d", l, bank, w));
    poison_in_memory(l, w);
    read_expect(p, l, 8'(1 << w), $sformatf("refill poison: line %h word %0d", l, w));
    expect_recs($sformatf("refill poison: line %h: the read miss", l), KindMemRead, SrcFill, bank,
                l, 0, int'(w), -1, 1, 1);
    repair(p, l, "refill poison");
  endtask

  task set_latency(int lo, int hi);
    foreach (env.dram[m]) begin
      env.dram[m].lat_min = lo;
      env.dram[m].lat_max = hi;
    end
  endtask

  task case_mshr();
    bit [33:0] l;
    int unsigned bank;
    int unsigned w;
    int unsigned v;
    int p;
    axl_axi_txn a;
    axl_axi_txn b;
    bit merged;
    l = fresh_line(bank);
    w = $urandom_range(7, 0);
    v = $urandom_range(7, 0);
    p = next_port();
    note($sformatf(
         "MSHR merge: line %h bank %0d word %0d poisoned, 8-byte write of word %0d", l, bank, w, v
         ));
    poison_in_memory(l, w);
    set_latency(SlowLat, SlowLat);
    a = gen.make(AXL_TXN_WRITE, p, {l, 6'(8 * v)}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd13);
    a.user = axuser;
    submit(a);
    b = gen.line_write(p, l, 6'd13);
    b.user = axuser;
    submit(b);
    while (!a.done || !b.done) ctrl.wait_cycles(1);
    n_mshr++;
    // Both B long before the refill that the first write's allocation asked for.
    merged = a.t_done < a.t_addr + HalfLat && b.t_done < a.t_addr + HalfLat;
    if (merged) n_merged++;
    else
      note($sformatf(
           "line %h: a write was acknowledged late (B %0d, %0d; AW %0d)",
           l,
           a.t_done,
           b.t_done,
           a.t_addr
           ));
    ctrl.wait_cycles(SlowLat + 100);
    set_latency(10, 40);
    if (a.bresp != axl_pkg::AXL_RESP_OKAY)
      fail($sformatf("MSHR merge: %s answered %0d", a.sprint(), a.bresp));
    if (b.bresp != axl_pkg::AXL_RESP_OKAY)
      fail($sformatf("MSHR merge: %s answered %0d", b.sprint(), b.bresp));
    // Merged: the FILL installs no poison and reports none (bank document, "Errors"). Not
    // merged, the full-line write came after a poisoned install: one record of the refill.
    if (merged)
      expect_no_recs($sformatf("MSHR merge: line %h: the refill under a merged write", l));
    else
      expect_recs($sformatf("MSHR merge: line %h: a refill before the full-line write", l),
                  KindMemRead, SrcFill, bank, l, 0, int'(w), -1, 1, 1);
    read_expect(p, l, 8'h00, $sformatf("MSHR merge: line %h after the install", l));
    expect_no_recs($sformatf("MSHR merge: line %h: read after the install", l));
  endtask

  task case_alloc();
    bit [33:0] l;
    int unsigned bank;
    int unsigned w;
    int p;
    l = fresh_line(bank);
    w = $urandom_range(7, 0);
    p = next_port();
    note($sformatf("full-line write miss: line %h bank %0d word %0d poisoned in memory", l, bank, w
         ));
    poison_in_memory(l, w);
    repair(p, l, "full-line write miss");
  endtask

  task case_spm();
    bit [33:0] l;
    int unsigned bank;
    int unsigned set;
    int unsigned w;
    int p;
    spm_setup(1, SpmBase);
    bank = $urandom_range(cfg.num_banks - 1, 0);
    set = $urandom_range(env.ref_mem.map.sets - 1, 0);
    l = spm_line(0, bank, set);
    p = next_port();
    write_bytes(p, l, 0, 64);
    expect_no_recs($sformatf("scratchpad: line %h: first write", l));
    for (int k = 0; k < 2; k++) begin
      w = $urandom_range(7, 0);
      note($sformatf(
           "scratchpad: line %h bank %0d set %0d word %0d, %s repair",
           l,
           bank,
           set,
           w,
           k == 0 ? string'("plain") : string'("exclusive")
           ));
      inj_arm(bank, w, $urandom_range(70, 0), 1'b1);
      write_bytes(p, l, 0, 64);
      inj_wait();
      model_poison(l, w);
      expect_no_recs($sformatf(
                     "scratchpad: line %h: the full-line write that carried the injection", l));
      if (k == 0) begin
        read_expect(p, l, 8'(1 << w), $sformatf("scratchpad: line %h word %0d injected", l, w));
        expect_recs($sformatf("scratchpad: line %h: read of the injected word %0d", l, w),
                    KindDataUncorr, SrcAccess, bank, l, 0, int'(w), -1, 1, 1);
        repair(p, l, "scratchpad");
      end else begin
        repair_excl(p, l, bank, w, "scratchpad exclusive");
      end
    end
  endtask

  virtual task body();
    apb_start();
    reg_wr(RegCtrl, 32'd0);
    next_set = $urandom_range(env.ref_mem.map.sets - 1, 0);
    expect_no_recs("after reset");
    for (int r = 0; r < 2; r++) begin
      case_hit();
      case_excl();
      case_refill();
      case_mshr();
      case_alloc();
    end
    case_spm();
    note($sformatf(
         "MSHR merge: %0d of %0d cases merged both writes before the refill", n_merged, n_mshr));
    if (n_merged == 0) fail("MSHR merge never reached: no case merged both writes before the fill");
  endtask

endclass
