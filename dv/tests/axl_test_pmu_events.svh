// pmu_events: each performance event of the bank document ("Performance events") and the
// registers document ("Performance counters", "Partition occupancy") counted against a count
// that does not come from the design's event output: the test's own stimulus, the DRAM models'
// burst counts, the bank-port monitor (axl_bank_race_mon into axl_bank_evt_log) and the
// demand-read classification monitor (axl_pf_class_mon into axl_pf_class_log). It extends
// pmu (helpers: counter programming, start, stop and read); the phases of pmu stay there.
//
// The cache is first emptied by a whole-cache clean and invalidate, so that every line state
// is known: after it every PMU_OCCn reads 0.
// 1. Evictions: the ways W of partition p of one set of one bank are filled by whole-line
//    writes in p, then E more lines of that set: write misses W + E (all, partition p, one port
//    by SRC_MASK), no write hit, evictions E, write-backs E (equal to the DRAM models' new
//    write bursts and to the bank-port monitor's write-back handshakes); PMU_OCCp = W.
// 2. Parked requests: one read miss (primary), four reads of the same line (the four secondary
//    targets of its MSHR) and then K more (K = wait-table entries - 1), with a 600-cycle DRAM:
//    the K reads find the target list full and park (each a new wait-table entry: the first
//    for the full target list, the others behind it). Parked exactly K, all in partition p and
//    from the last port (filters checked both ways); read misses 5, read hits K (the parked
//    reads replay after the fill and hit). Replays are bounded, not counted: each parked read
//    replays at least once, and a replay squashed by the set hazard of the fill that woke it
//    is offered again, a cycle-level timing that the bank document does not fix; the bound is
//    K to 3K + 2.
// 3. MSHRs full: NumMshr read misses to distinct sets of one bank, 600-cycle DRAM: read misses
//    NumMshr, no park, and MSHR-full cycles within 12 of the monitor's distance from the last
//    request the bank accepted to the first fill presented to it. Bounded only: the MSHR file's
//    allocation (S4) and release lie a few pipeline stages inside the bank's ports, which the
//    specification does not fix to the cycle.
// 4. Prefetch: two ascending streams of demand reads with the normal hint, one slow (60 cycles
//    between reads) and one with the reads back to back (so that demand reads meet prefetches
//    still in flight; the test fails if none does, since the late count would go untested):
//    prefetches issued equal the prefetch requests the banks accepted (bank-port monitor);
//    useful prefetches equal the demand reads that found their line resident at their S3
//    decision (fresh lines, read once each: a resident one was filled by a prefetch), late ones
//    those that found an MSHR opened by a prefetch; read hits and misses the same classes; the
//    requester and partition filters of both events checked both ways.
// 5. Partition IDs at or above NumParts count as partition 0 (bank document): fresh lines
//    written and read with partition ID 7 count under PART_MASK bit 0 (bit 7 with eight
//    partitions) and not under the others; empty filters count nothing.
// Atomics, ECC corrections and the cycle counter are counted by pmu (phases 2, 4 and 1).
class axl_test_pmu_events extends axl_test_pmu;

  localparam bit [33:0] EvBase = 34'h0360_0000;
  localparam int SlowLat = 600;  // DRAM latency of the park and MSHR-full phases
  localparam int MshrSlack = 12;
  localparam int NStream = 32;
  localparam int NPart7 = 6;

  int unsigned bank;  // bank of the directed phases
  int unsigned set_e;  // the set of the eviction phase
  int occ_exp[8];  // expected PMU_OCCn
  int lat_min0;
  int lat_max0;

  function new(axl_env_cfg cfg);
    super.new(cfg);
    name = "pmu_events";
  endfunction

  virtual function void configure();
    cfg.min_reads = 40;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  function int dram_writes();
    int n;
    n = 0;
    foreach (env.dram[m]) n += env.dram[m].n_writes;
    return n;
  endfunction

  function int popcount16(bit [15:0] v);
    int n;
    n = 0;
    for (int i = 0; i < 16; i++) n += int'(v[i]);
    return n;
  endfunction

  // Wait-table entries of a bank (bank document, "Wait table", "Size").
  function int wait_entries();
    if (cfg.num_mshr >= 16) return 8;
    if (cfg.num_mshr >= 8) return 4;
    return 2;
  endfunction

  task occ_all(string what);
    for (int k = 0; k < 8; k++) occ_expect(k, occ_exp[k], what);
  endtask

  // A fresh line of `bank` whose set is not `set_e` and not in `used`.
  function bit [33:0] fresh_line(ref int unsigned used[$]);
    bit [33:0] l;
    int unsigned s;
    forever begin
      l = next_fresh++;
      s = env.ref_mem.map.set_of(l);
      if (env.ref_mem.map.bank_of(l) == bank && s != set_e) begin
        bit seen;
        seen = 1'b0;
        foreach (used[i]) if (used[i] == s) seen = 1'b1;
        if (!seen) begin
          used.push_back(s);
          return l;
        end
      end
    end
  endfunction

  task set_lat(int lo, int hi);
    env.set_dram_latency(lo, hi);
  endtask

  task empty_cache();
    mnt_begin();
    mnt_go(MntCleanInval, ScopeAll);
    mnt_wait();
    env.wait_quiet();
    foreach (occ_exp[k]) occ_exp[k] = 0;
    occ_all("after a whole-cache clean and invalidate");
  endtask

  task phase_evict();
    bit [31:0] d;
    bit [33:0] q[$];
    int wp;
    int e;
    int n;
    int np;
    int n_last;
    int w0;
    longint t0;
    np = int'(cfg.num_ports);
    reg_rd(RegPartWays0 + 12'(4 * part1), d);
    wp = popcount16(d[15:0] & all_ways());
    if (wp == 0) begin
      fail($sformatf("PART_WAYS%0d = %h: no way to allocate into", part1, d));
      return;
    end
    e = 3;
    n = wp + e;
    lines_of_set(EvBase, bank, set_e, n, q);
    n_last = 0;
    for (int i = 0; i < n; i++) if (i % np == np - 1) n_last++;
    pmu_sel(0, EvWrMiss);
    pmu_sel(1, EvWrHit);
    pmu_sel(2, EvEvict);
    pmu_sel(3, EvWb);
    pmu_sel(4, EvWrMiss, SrcAll, 8'(1 << part1));
    pmu_sel(5, EvWrMiss, 6'(1 << (np - 1)));
    pmu_sel(6, EvWrMiss, SrcAll, 8'(~(8'(1 << part1))));
    pmu_sel(7, EvRdMiss);
    axl_bank_evt_log::clear();
    w0 = dram_writes();
    pmu_start();
    foreach (q[i]) line_wr(i % np, q[i], user_of(3'(part1), axl_pkg::AXL_PF_NONE), 6'(i % 8));
    // The victims' write-backs leave after the writes completed.
    t0 = ctrl.cycle;
    while (dram_writes() - w0 < e && ctrl.cycle - t0 < 4000) ctrl.wait_cycles(1);
    pmu_stop();
    expect_eq(0, n, "write misses");
    expect_eq(1, 0, "write hits");
    expect_eq(2, e, "evictions");
    expect_eq(3, e, "write-backs");
    expect_eq(4, n, "write misses of the partition");
    expect_eq(5, n_last, "write misses of the last port");
    expect_eq(6, 0, "write misses of the other partitions");
    expect_eq(7, 0, "read misses");
    if (dram_writes() - w0 != e) begin
      fail($sformatf("DRAM write bursts %0d, expected %0d write-backs", dram_writes() - w0, e));
    end
    if (axl_bank_evt_log::sum_wb() != longint'(e)) begin
      fail($sformatf("bank-port write-backs %0d, expected %0d", axl_bank_evt_log::sum_wb(), e));
    end
    occ_exp[part1] += wp;
    occ_all("after the eviction phase");
    // The lines are read back (scoreboard).
    foreach (q[i]) line_rd(0, q[i], user_of(3'(part1), axl_pkg::AXL_PF_NONE), 6'd9);
  endtask

  task phase_park();
    axl_axi_txn t[$];
    axl_axi_txn r;
    int unsigned used[$];
    bit [33:0] l;
    int k;
    int np;
    int pl;
    np = int'(cfg.num_ports);
    pl = np - 1;
    k  = wait_entries() - 1;
    l  = fresh_line(used);
    set_lat(SlowLat, SlowLat);
    pmu_sel(0, EvPark);
    pmu_sel(1, EvReplay);
    pmu_sel(2, EvRdMiss);
    pmu_sel(3, EvRdHit);
    pmu_sel(4, EvPark, SrcAll, 8'(1 << part1));
    pmu_sel(5, EvPark, SrcAll, 8'(~(8'(1 << part1))));
    pmu_sel(6, EvPark, 6'(1 << pl));
    pmu_sel(7, EvPark, 6'(SrcAll & ~(6'(1 << pl))));
    pmu_start();
    // Primary and four secondary targets in partition 0, then K reads in partition p from the
    // last port; 16 cycles apart, so that no read meets the set hazard of the one before.
    for (int i = 0; i < 5 + k; i++) begin
      if (i < 5) r = gen.line_read(i % np, l, 6'(20 + i));
      else r = gen.line_read(pl, l, 6'(30 + i));
      r.user = (i < 5) ? user_of(0, axl_pkg::AXL_PF_NONE) :
          user_of(3'(part1), axl_pkg::AXL_PF_NONE);
      t.push_back(r);
      submit(r);
      ctrl.wait_cycles(16);
    end
    wait_all(t);
    pmu_stop();
    set_lat(lat_min0, lat_max0);
    expect_eq(0, k, "parked reads");
    expect_range(1, longint'(k), longint'(3 * k + 2), "replays");
    expect_eq(2, 5, "read misses (primary and four secondary targets)");
    expect_eq(3, k, "read hits (parked reads replayed after the fill)");
    expect_eq(4, k, "parked reads of the partition");
    expect_eq(5, 0, "parked reads of the other partitions");
    expect_eq(6, k, "parked reads of the last port");
    if (np > 1) expect_eq(7, 0, "parked reads of the other requesters");
    note($sformatf("park phase: %0d parked, %0d replays", cnt[0], cnt[1]));
    occ_exp[0]++;
    occ_all("after the park phase");
  endtask

  task phase_mshr_full();
    axl_axi_txn t[$];
    axl_axi_txn r;
    int unsigned used[$];
    int nm;
    longint gap;
    nm = int'(cfg.num_mshr);
    set_lat(SlowLat, SlowLat);
    pmu_sel(0, EvMshrFull);
    pmu_sel(1, EvRdMiss);
    pmu_sel(2, EvPark);
    pmu_sel(3, EvCycles);
    pmu_sel(4, EvRdHit);
    pmu_sel(5, EvEvict);
    pmu_sel(6, EvRdMiss, 6'h10);
    pmu_sel(7, EvWb);
    // The park phase's line, so that its set is not used again.
    used.push_back(env.ref_mem.map.set_of(next_fresh - 1));
    axl_bank_evt_log::clear();
    pmu_start();
    for (int i = 0; i < nm; i++) begin
      r = gen.line_read(i % int'(cfg.num_ports), fresh_line(used), 6'(40 + i % 16));
      r.user = user_of(0, axl_pkg::AXL_PF_NONE);
      t.push_back(r);
      submit(r);
    end
    wait_all(t);
    pmu_stop();
    set_lat(lat_min0, lat_max0);
    gap = axl_bank_evt_log::first_fill_cyc[bank] - axl_bank_evt_log::last_req_cyc[bank];
    note($sformatf(
         "MSHR phase: %0d cycles full, monitor distance %0d (last request %0d, fill %0d)",
         cnt[0],
         gap,
         axl_bank_evt_log::last_req_cyc[bank],
         axl_bank_evt_log::first_fill_cyc[bank]
         ));
    if (axl_bank_evt_log::last_req_cyc[bank] < 0 || axl_bank_evt_log::first_fill_cyc[bank] < 0 ||
        gap < longint'(SlowLat) / 2) begin
      fail($sformatf(
           "MSHR phase: monitor saw no request or fill, or a fill %0d cycles after %s",
           gap,
           "the last request (every miss must be accepted before a fill)"
           ));
    end else begin
      expect_range(0, gap - longint'(MshrSlack), gap + longint'(MshrSlack),
                   "cycles with every MSHR busy");
    end
    expect_eq(1, nm, "read misses");
    expect_eq(2, 0, "parked requests");
    expect_eq(4, 0, "read hits");
    expect_eq(5, 0, "evictions");
    expect_eq(6, 0, "read misses of the prefetcher");
    expect_eq(7, 0, "write-backs");
    occ_exp[0] += nm;
    occ_all("after the MSHR phase");
  endtask

  task phase_pf_exact();
    axl_axi_txn t;
    int unsigned dis0;
    int n_res;
    int n_pfm;
    int n_other;
    bit [33:0] lines[$];
    longint unsigned pf_req;
    pmu_sel(0, EvPfIssued);
    pmu_sel(1, EvPfUseful);
    pmu_sel(2, EvPfLate);
    pmu_sel(3, EvRdHit);
    pmu_sel(4, EvRdMiss);
    pmu_sel(5, EvPfUseful, 6'h01);
    pmu_sel(6, EvPfUseful, 6'h3E);
    pmu_sel(7, EvPfLate, SrcAll, 8'hFE);
    next_fresh = next_fresh + 34'h2000;
    dis0 = axl_pf_class_log::n_disagree;
    axl_bank_evt_log::clear();
    pmu_start();
    // A slow stream (prefetches arrive before the demand: useful), then, in another page, a
    // fast one (demand reads back to back catch prefetches in flight: late).
    for (int i = 0; i < 2 * NStream; i++) begin
      if (i == NStream) next_fresh = next_fresh + 34'h100;
      lines.push_back(next_fresh);
      t = gen.line_read(0, next_fresh++, 6'd12);
      t.user = user_of(0, axl_pkg::AXL_PF_NORMAL);
      do_txn(t);
      if (i < NStream) ctrl.wait_cycles(60);
    end
    // Prefetches follow demand accesses only: none is issued once the stream has stopped and
    // its last prefetches have been answered.
    env.wait_quiet();
    ctrl.wait_cycles(2000);
    pmu_stop();
    pf_req  = axl_bank_evt_log::sum_pf_req();
    n_res   = 0;
    n_pfm   = 0;
    n_other = 0;
    foreach (lines[i]) begin
      axl_pf_class_log::class_e c;
      c = axl_pf_class_log::take(lines[i]);
      if (c == axl_pf_class_log::ClassNone) fail($sformatf("no S3 decision of line %h", lines[i]));
      else if (c == axl_pf_class_log::ClassResident) n_res++;
      else if (c == axl_pf_class_log::ClassPfMshr) n_pfm++;
      else n_other++;
    end
    note($sformatf(
         "prefetch phase: %0d issued (%0d at the banks), %0d resident, %0d late, %0d %s",
         cnt[0],
         pf_req,
         n_res,
         n_pfm,
         n_other,
         "missed"
         ));
    if (axl_pf_class_log::n_disagree != dis0) fail("classification monitor disagrees with a bank");
    if (pf_req == 0) fail("the stream issued no prefetch");
    if (n_res == 0) fail("no demand read found a prefetched line");
    if (n_pfm == 0) fail("no demand read met a prefetch in flight: the late count is not tested");
    expect_eq(0, int'(pf_req), "prefetches issued (bank-port monitor)");
    expect_eq(1, n_res, "useful prefetches (reads resident at S3)");
    expect_eq(2, n_pfm, "late prefetches (reads merged into a prefetch MSHR)");
    expect_eq(3, n_res, "read hits");
    expect_eq(4, n_pfm + n_other, "read misses");
    expect_eq(5, n_res, "useful prefetches of port 0");
    expect_eq(6, 0, "useful prefetches of the other requesters");
    expect_eq(7, 0, "late prefetches of the other partitions");
  endtask

  task phase_part_alias();
    bit [33:0] q[$];
    int unsigned used[$];
    int pa;  // partition the events name
    pa = (cfg.num_parts > 7) ? 7 : 0;
    pmu_sel(0, EvWrMiss, SrcAll, 8'(1 << pa));
    pmu_sel(1, EvWrMiss, SrcAll, 8'(~(8'(1 << pa))));
    pmu_sel(2, EvRdHit, SrcAll, 8'(1 << pa));
    pmu_sel(3, EvRdHit, SrcAll, 8'(~(8'(1 << pa))));
    pmu_sel(4, EvWrMiss, 6'h00);
    pmu_sel(5, EvRdHit, SrcAll, 8'h00);
    pmu_sel(6, EvWrHit);
    pmu_sel(7, EvEvict);
    // Distinct sets of the bank away from every set used so far: nothing is evicted.
    used.push_back(set_e);
    next_fresh = next_fresh + 34'h4000;
    for (int i = 0; i < NPart7; i++) q.push_back(fresh_line(used));
    pmu_start();
    foreach (q[i]) line_wr(0, q[i], user_of(3'd7, axl_pkg::AXL_PF_NONE), 6'd5);
    foreach (q[i]) line_rd(0, q[i], user_of(3'd7, axl_pkg::AXL_PF_NONE), 6'd6);
    pmu_stop();
    expect_eq(0, NPart7, "write misses of partition ID 7");
    expect_eq(1, 0, "write misses of the other partitions");
    expect_eq(2, NPart7, "read hits of partition ID 7");
    expect_eq(3, 0, "read hits of the other partitions");
    expect_eq(4, 0, "write misses with an empty requester filter");
    expect_eq(5, 0, "read hits with an empty partition filter");
    expect_eq(6, 0, "write hits");
    expect_eq(7, 0, "evictions");
  endtask

  virtual task body();
    part1 = (cfg.num_parts > 1) ? 1 : 0;
    next_fresh = EvBase + 34'h1_0000;
    bank = cfg.num_banks - 1;
    set_e = 5;
    lat_min0 = env.dram[0].lat_min;
    lat_max0 = env.dram[0].lat_max;
    apb_start();
    reg_wr(RegPmuCtrl, 32'h0);
    empty_cache();
    phase_evict();
    phase_park();
    phase_mshr_full();
    occ_all("before the prefetch phase");
    phase_pf_exact();
    phase_part_alias();
  endtask

endclass
