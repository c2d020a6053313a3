// mshr_reuse: MSHR entries reused for new lines that alias in the match logic (architecture,
// "Misses": a miss to a line that an MSHR already holds merges into that entry; any other
// miss allocates its own entry; an entry is free again once its line is installed).
//
// Per bank, on a slow memory (200 to 300 cycles, fills reordered), with data checked by the
// scoreboard against the reference model:
// 1. Same set: batches of min(NumMshr, NumWays) reads of distinct lines of one set (equal set
//    index, different tags) are sent together on distinct IDs over every port, each followed by
//    a 4-byte write and a second read of the same line (a write merge and a secondary target).
//    Every line of a batch is in flight at once, so an entry whose match compares fewer bits
//    than the whole line gives another line's data. Each batch reuses the entries of the one
//    before.
// 2. One address bit apart: for every tag bit k of the line address, a line that differs from
//    a base line only in bit k (and, where bit k enters the bank hash, in the low bank-select
//    bits that bring it back to the same bank) is read together with the base line.
// 3. Stale entries: after a batch, lines of the same set are read one at a time until the
//    batch's lines are evicted (one access in flight, so one entry is used); the entries that
//    held the batch's lines are free and keep their old line. The batch's lines are then read
//    again, one at a time and then together: a match against an entry that is no longer valid
//    merges the read into a dead entry.
class axl_test_mshr_reuse extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0260_0000;

  int unsigned batch;  // lines in flight per batch
  int n_lines;  // distinct lines read

  function new(axl_env_cfg cfg);
    super.new("mshr_reuse", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 64;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    env.set_dram_latency(200, 300);
  endfunction

  // Line read, a 4-byte write into it and a second read, on IDs of their own (the write and
  // the second read come from another port when there is one).
  function void miss_with_merges(int k, bit [33:0] l);
    axl_axi_txn t;
    int p;
    int p2;
    p  = k % int'(cfg.num_ports);
    p2 = (k + 1) % int'(cfg.num_ports);
    submit(gen.line_read(p, l, 6'(32 + k % 16)));
    t = gen.make(AXL_TXN_WRITE, p2, {l, 6'(4 * (k % 16))}, 0, 3'd2, axl_pkg::AXL_BURST_INCR,
                 6'(48 + k % 8));
    submit(t);
    submit(gen.line_read(p2, l, 6'(56 + k % 8)));
    n_lines++;
  endfunction

  // Lines of bank `bank` and set `set`, `n` of them, from `base` on.
  function void set_lines(bit [33:0] base, int unsigned bank, int unsigned set, int n,
                          ref bit [33:0] q[$]);
    lines_of_set(base, bank, set, n, q);
  endfunction

  // Evicts the lines of `q` (one set of one bank) with reads of other lines of that set, one
  // at a time, so that one MSHR entry is in use.
  task evict_serial(bit [33:0] q[$], bit [33:0] other_base);
    bit [33:0] ev[$];
    axl_ref_map m;
    m = env.ref_mem.map;
    lines_of_set(other_base, m.bank_of(q[0]), m.set_of(q[0]), 2 * int'(cfg.num_ways), ev);
    foreach (ev[i]) do_txn(gen.line_read(i % int'(cfg.num_ports), ev[i], 6'd1));
  endtask

  // Phases 1 and 3 in bank `bank`.
  task same_set(int unsigned bank, int unsigned set, bit [33:0] base);
    bit [33:0] q[$];
    for (int r = 0; r < 3; r++) begin
      set_lines(base + 34'(r) * (34'(batch) << 16), bank, set, int'(batch), q);
      foreach (q[i]) miss_with_merges(i, q[i]);
      env.wait_quiet();
    end
    // Stale entries: the last batch's entries are free and hold its lines.
    env.set_dram_latency(60, 100);
    evict_serial(q, base + 34'h8_0000);
    foreach (q[i]) do_txn(gen.line_read(i % int'(cfg.num_ports), q[i], 6'd2));
    evict_serial(q, base + 34'h9_0000);
    foreach (q[i]) miss_with_merges(i, q[i]);
    env.wait_quiet();
    env.set_dram_latency(200, 300);
  endtask

  // Phase 2 in bank `bank`: base line `b` and its one-bit neighbours, `batch` at a time.
  task one_bit_apart(bit [33:0] b, int unsigned first_tag_bit);
    axl_ref_map m;
    bit [33:0] q[$];
    bit [33:0] l;
    int unsigned bank;
    m = env.ref_mem.map;
    bank = m.bank_of(b);
    for (int unsigned k = first_tag_bit; k < 34; k++) begin
      l = b ^ (34'(1) << k);
      // Bring the line back to the base line's bank through the bank-select bits.
      for (int unsigned c = 0; c < (1 << m.bank_w) && m.bank_of(l) != bank; c++) begin
        l = (b ^ (34'(1) << k)) ^ 34'(c);
      end
      if (m.bank_of(l) != bank) begin
        fail($sformatf("stimulus: no line of bank %0d one bit (%0d) apart from %h", bank, k, b));
        continue;
      end
      // Lines of the scratchpad window are not cacheable: there is none by default.
      q.push_back(l);
    end
    while (q.size() > 0) begin
      miss_with_merges(0, b);
      for (int unsigned i = 1; i < batch && q.size() > 0; i++) begin
        l = q.pop_front();
        miss_with_merges(int'(i), l);
      end
      env.wait_quiet();
    end
  endtask

  virtual task body();
    axl_ref_map  m;
    int unsigned set;
    int unsigned tag_lo;
    m = env.ref_mem.map;
    n_lines = 0;
    batch = cfg.num_mshr < cfg.num_ways ? cfg.num_mshr : cfg.num_ways;
    tag_lo = m.bank_w + m.set_w;
    for (int unsigned bk = 0; bk < cfg.num_banks; bk++) begin
      set = (17 * bk + 5) % m.sets;
      same_set(bk, set, Base + 34'(bk) * 34'h10_0000);
      note($sformatf("bank %0d: same-set batches and stale entries done", bk));
    end
    // One base line per bank, away from the lines above.
    for (int unsigned bk = 0; bk < cfg.num_banks; bk++) begin
      bit [33:0] q[$];
      lines_of_set(Base + 34'h80_0000, bk, (23 * bk + 9) % m.sets, 1, q);
      one_bit_apart(q[0], tag_lo);
    end
    note($sformatf("%0d line misses with merges sent, batches of %0d", n_lines, batch));
  endtask

endclass
