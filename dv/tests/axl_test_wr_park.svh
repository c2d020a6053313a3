// wr_park: many requests parked in the wait table and replayed (bank document, "Wait table":
// a WRITE to a line whose MSHR holds a read target, a READ to an MSHR with four secondary
// targets, an ATOMIC whose line has an MSHR, a miss without a free MSHR or victim way, and
// every request behind a parked request of its line park; with the table full a request that
// must wait holds the request window). A parked write is acknowledged only when its replay
// commits, with the bytes it carried at acceptance.
//
// Every line of the test maps to two sets of one bank (bank hash and set index of the
// reference model's address map, default hash masks), with more lines than ways in each set,
// so that misses evict, queue on the MSHRs and park. The DRAM models are slow (100 to 250
// cycles, reordered), so that lines stay in flight while the ports pile requests onto them.
// 1. Random traffic over the test's lines from every port: reads and writes of every size,
//    INCR and WRAP bursts within a line, random and single-lane strobes, allocating and
//    non-allocating writes, atomics of every kind and exclusive pairs (the generator keeps an
//    exclusive write behind its read).
// 2. Storms: each round takes three lines of the two sets; every port sends, without waiting,
//    on each line a whole-line read, a write with random size, burst and strobes, an
//    AtomicLoad ADD, a second write, an AtomicSwap and a second read; port 0 also has an
//    exclusive read of one of the lines completed before the round and sends its exclusive
//    write first in the storm, racing the other ports' writes to that line.
// 3. A read of every line from rotating ports.
// The scoreboard checks every read, atomic return and exclusive answer against the reference
// model. The test fails unless the stressed bank parked requests in new entries, parked a
// request behind a parked request of its line, and held its window with the table full
// (observation points obs_park, obs_park_behind and obs_hold, counted by axl_bank_race_mon).
class axl_test_wr_park extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0270_0000;
  localparam int Rounds = 24;  // storm rounds
  localparam int StormLines = 3;  // lines per storm round
  localparam bit [5:0] AtopAddLe = 6'b10_0000;  // AtomicLoad, ADD, little-endian
  localparam bit [5:0] StormRdId = 6'd2;  // first ID of the storm reads
  localparam bit [5:0] StormWrId = 6'd20;  // first ID of the storm writes
  localparam bit [5:0] StormAmoId = 6'd48;  // first ID of the storm atomics (one per atomic)
  localparam bit [5:0] StormExclId = 6'd40;  // exclusive pair of port 0

  int unsigned bank;  // the stressed bank
  int unsigned sets[2];  // its two sets
  bit [33:0] lines[$];  // every line of the test
  int n_storm_txns;
  int n_excl_pass;
  int n_excl_fail;

  function new(axl_env_cfg cfg);
    super.new("wr_park", cfg);
    n_storm_txns = 0;
    n_excl_pass  = 0;
    n_excl_fail  = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 200;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  // The pool holds only the test's lines: lines_per_set = 1.5 times the ways plus two, in each
  // of two sets of one bank.
  virtual function void build_pool();
    bit [33:0] q[$];
    axl_ref_map m;
    int n;
    m = env.ref_mem.map;
    bank = cfg.seed % cfg.num_banks;
    sets[0] = $urandom_range(m.sets - 1, 0);
    sets[1] = (sets[0] + 1 + $urandom_range(m.sets - 2, 0)) % m.sets;
    n = int'(cfg.num_ways * 3 / 2) + 2;
    lines.delete();
    foreach (sets[i]) begin
      lines_of_set(Base + 34'(i) * 34'h4_0000, bank, sets[i], n, q);
      foreach (q[k]) lines.push_back(q[k]);
    end
    pool = new(env.ref_mem.map, {Base, 6'd0}, 0, 0, 0, 40'd64);
    foreach (lines[k]) pool.hot.push_back(lines[k]);
    pool.hot_pct = 100;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    env.set_dram_latency(100, 250);
    gen.read_pct = 45;
    gen.wrap_pct = 25;
    gen.multi_line_pct = 0;  // every burst stays in one line of the test
    gen.narrow_pct = 30;
    gen.partial_strb_pct = 60;
    gen.alloc_pct = 80;
    gen.user_pct = 0;  // no prefetch hint: demand traffic only
    gen.atomic_pct = 8;
    gen.excl_pct = 8;
    gen.ref_mem = env.ref_mem;
  endfunction

  // A write within line `l`: random size, INCR from a random aligned offset or WRAP of up to
  // 64 bytes, strobes full, random or single-lane.
  function axl_axi_txn line_part_write(int port, bit [33:0] l, bit [5:0] id);
    axl_axi_txn t;
    bit [2:0] size;
    int unsigned nbytes;
    int unsigned beats;
    int unsigned off;
    axl_pkg::axl_burst_e burst;
    size = 3'($urandom_range(int'(cfg.port_size()), 0));
    nbytes = 1 << size;
    off = $urandom_range(63, 0) & ~(nbytes - 1);
    if (axl_dv_chance(30) && 64 / nbytes >= 2) begin
      burst = axl_pkg::AXL_BURST_WRAP;
      beats = 2;
      // WRAP lengths 2, 4, 8 or 16 beats, at most the line.
      while (beats * 2 * nbytes <= 64 && beats < 16 && axl_dv_chance(50)) beats *= 2;
    end else begin
      burst = axl_pkg::AXL_BURST_INCR;
      beats = $urandom_range((64 - off) / nbytes, 1);
    end
    t = gen.make(AXL_TXN_WRITE, port, {l, 6'(off)}, int'(beats) - 1, size, burst, id);
    case ($urandom_range(
        2, 0
    ))
      0: t.fill_payload(AXL_STRB_FULL);
      1: t.fill_payload(AXL_STRB_RANDOM);
      default: t.fill_payload(AXL_STRB_SPARSE);
    endcase
    t.cache = axl_dv_chance(85) ? 4'b1111 : 4'b0011;
    return t;
  endfunction

  // An AtomicLoad ADD or an AtomicSwap of 1 to 8 bytes at a random aligned offset of `l`.
  function axl_axi_txn line_atomic(int port, bit [33:0] l, bit swap, bit [5:0] id);
    bit [2:0] size;
    bit [5:0] off;
    size = 3'($urandom_range(3, 0));
    off  = 6'(32'($urandom_range(63, 0)) & ~((32'(1) << size) - 1));
    return atomic(
        port,
        swap ? axl_ref_amo::AtopSwap : AtopAddLe,
        {
          l, off
        },
        size,
        {
          $urandom(), $urandom()
        },
        64'd0,
        id
    );
  endfunction

  // One storm round on `StormLines` distinct lines of the test.
  task storm(int r);
    bit [33:0] sl[$];
    bit [33:0] l;
    axl_axi_txn xr;
    axl_axi_txn xw;
    int sub;
    bit taken;
    while (sl.size() < StormLines) begin
      l = lines[$urandom_range(lines.size()-1, 0)];
      taken = 1'b0;
      foreach (sl[k]) if (sl[k] == l) taken = 1'b1;
      if (!taken) sl.push_back(l);
    end
    // The exclusive read of port 0 completes first; its write goes into the storm.
    xr = excl_read(0, {sl[r%StormLines], 6'd0}, 0, 3'd3, StormExclId);
    do_txn(xr);
    // The exclusive write goes first, so that it races the other ports' writes to its line.
    xw = excl_write(0, xr.addr, 0, 3'd3, StormExclId);
    submit(xw);
    sub = 1;
    for (int i = 0; i < StormLines; i++) begin
      for (int p = 0; p < int'(cfg.num_ports); p++) begin
        submit(gen.line_read(p, sl[i], StormRdId + 6'(2 * i)));
        submit(line_part_write(p, sl[i], StormWrId + 6'(2 * i)));
        submit(line_atomic(p, sl[i], 1'b0, StormAmoId + 6'(2 * i)));
        submit(line_part_write(p, sl[i], StormWrId + 6'(2 * i + 1)));
        submit(line_atomic(p, sl[i], 1'b1, StormAmoId + 6'(2 * i + 1)));
        submit(gen.line_read(p, sl[i], StormRdId + 6'(2 * i + 1)));
        sub += 6;
      end
    end
    n_storm_txns += sub;
    env.wait_quiet();
    if (xw.bresp == axl_pkg::AXL_RESP_EXOKAY) n_excl_pass++;
    else n_excl_fail++;
  endtask

  virtual task body();
    int per_port;
    axl_bank_evt_log::clear();
    note($sformatf(
         "bank %0d, sets %0d and %0d, %0d lines (%0d ways)",
         bank,
         sets[0],
         sets[1],
         lines.size(),
         cfg.num_ways
         ));
    per_port = 150;
    stream_random(per_port * int'(cfg.num_ports), 8);
    env.wait_quiet();
    note($sformatf(
         "random phase done: %0d parks, %0d holds in bank %0d",
         axl_bank_evt_log::n_park[bank],
         axl_bank_evt_log::n_hold[bank],
         bank
         ));
    for (int r = 0; r < Rounds; r++) storm(r);
    note($sformatf("%0d storm rounds done, %0d transactions", Rounds, n_storm_txns));
    // Read every line of the test.
    sweep_pool();
  endtask

  virtual function void check();
    longint unsigned n_park;
    longint unsigned n_behind;
    longint unsigned n_again;
    longint unsigned n_hold;
    n_park   = axl_bank_evt_log::n_park[bank];
    n_behind = axl_bank_evt_log::n_park_behind[bank];
    n_again  = axl_bank_evt_log::n_park_again[bank];
    n_hold   = axl_bank_evt_log::n_hold[bank];
    $display("%s: bank %0d wait table: %0d parks (%0d behind a parked request), %0d parked again,",
             name, bank, n_park, n_behind, n_again);
    $display("%s: %0d cycles holding the window with the table full; exclusive writes in storms:",
             name, n_hold);
    $display("%s: %0d passed, %0d failed", name, n_excl_pass, n_excl_fail);
    if (n_park == 0) fail($sformatf("bank %0d parked no request in the wait table", bank));
    if (n_behind == 0) begin
      fail($sformatf("bank %0d parked no request behind a parked request of its line", bank));
    end
    if (n_hold == 0) fail($sformatf("bank %0d: the wait table was never full", bank));
  endfunction

endclass
