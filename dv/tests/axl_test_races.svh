// races: directed tests that make three of the specification's races happen by construction,
// each counted by the exact cover point of the race monitor (axl_bank_race_mon, cg_race) and
// with every value checked by the scoreboard. The other two are race_spm (ways moved to
// scratchpad while they hold dirty lines) and race_uncorr (an uncorrectable error found on a
// dirty victim during eviction).
//
// 1. Victim re-miss (victim_remiss), twice the iterations: every way of one set
//    (the target) and of another set of the same bank (the filler) is written (dirty); the DRAM
//    models stop taking write addresses and write data; 2 to 7 reads of new lines (sweeping over
//    the iterations) evict filler lines, whose write-backs fill the memory-side manager; then
//    (NumWb - 2) / 2 reads (at least one) evict dirty target lines, which stay in the bank's
//    write-back buffer where the filler count matches what the memory side takes; another port
//    reads every target line again, and each read of a victim still in the buffer is a new miss to
//    its line. The DRAM channels open again after a while; the re-reads must return the data.
//    Then, for every configuration (the step above needs more write-back entries than the
//    Controller's two to leave a victim in the buffer), the same race with slow write
//    acknowledgements instead: the DRAM latency is raised to SlowWbLat, every way of one set is
//    written (dirty), as many reads of new lines of the set evict every target line, and
//    another port reads every target line again shortly after: each victim still waiting for
//    its write acknowledgement in the buffer is a new miss to its line (victim_remiss_wb:
//    the write-back was handed over; on the Controller the memory side tracks as many
//    write-backs as the bank has entries, so this step does not reach victim_remiss there).
//    iters / 2 iterations.
// 2. Fill merge (merge_fill): port 0 writes a few bytes of a line that misses (write-allocate:
//    the MSHR refills the rest and has no read target, so writes merge into it); from shortly
//    before the refill can return until after it is installed, every port writes other bytes
//    of the line back to back, so that writes reach the MSHR while its fill is presented and
//    not yet installed. The DRAM latency is fixed, so the window is known. Then both ports
//    read the line back. Three times the iterations of the others (about one merge into the
//    arriving fill per iteration).
// 3. Range clean against live writes (clean_wr_hit): a block of lines is written (dirty), a
//    range clean of the block is issued, and meanwhile every port keeps writing the block's
//    lines; the DRAM answers write-backs late (its latency is raised), so writes meet lines
//    whose clean write-back is still unacknowledged. After the clean completes, every line is
//    read back.
// +race_iters=N sets the iterations of each of the three (default 40).
class axl_test_races extends axl_test_feat_base;

  localparam int Lat = 40;  // DRAM latency of the fill-merge phase
  localparam int CleanLines = 64;  // lines of each range clean
  localparam int SlowWbLat = 200;  // DRAM latency of the slow-acknowledgement victim step

  int iters;

  function new(axl_env_cfg cfg);
    super.new("races", cfg);
    iters = 40;
  endfunction

  virtual function void configure();
    void'($value$plusargs("race_iters=%d", iters));
    cfg.min_reads = iters * (int'(cfg.num_ways) + 2);
    cfg.watchdog_cycles = 8_000_000;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(Lat);
  endfunction

  virtual task body();
    apb_start();
    victim_remiss(34'h0280_0000);  // byte address 0xa0_0000_0000
    victim_remiss_slow(34'h02A0_0000);  // byte address 0xa8_0000_0000
    merge_fill(34'h0260_0000);  // byte address 0x98_0000_0000
    clean_writes(34'h0240_0000);  // byte address 0x90_0000_0000
  endtask

  // A whole-line read that neither trains nor triggers the prefetcher.
  function axl_axi_txn no_pf_read(int port, bit [33:0] l, bit [5:0] id);
    axl_axi_txn t;
    t = gen.line_read(port, l, id);
    t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
    return t;
  endfunction

  function axl_axi_txn no_pf_write(int port, bit [33:0] l, bit [5:0] id);
    axl_axi_txn t;
    t = gen.line_write(port, l, id);
    t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
    return t;
  endfunction

  task dram_writes(bit open);
    foreach (env.dram[m]) begin
      env.dram[m].aw_ready_pct = open ? 100 : 0;
      env.dram[m].w_ready_pct  = open ? 100 : 0;
    end
  endtask

  // Reads of `n` lines, waited for until all completed or for at most 400 cycles (a read whose
  // victim finds the write-back buffer full waits for the stalled DRAM).
  task evict_reads(int port, bit [33:0] q[$], int from, int n, int id0);
    axl_axi_txn ev[$];
    longint t0;
    for (int i = 0; i < n; i++) begin
      ev.push_back(no_pf_read(port, q[from+i], 6'(id0 + i % 8)));
      submit(ev[i]);
    end
    t0 = ctrl.cycle;
    foreach (ev[i]) while (!ev[i].done && ctrl.cycle - t0 < 400) ctrl.wait_cycles(1);
  endtask

  task victim_remiss(bit [33:0] base);
    bit [33:0] q[$];
    bit [33:0] f[$];
    int nways;
    int k;
    int nf;
    int bank;
    int set;
    int rp;
    nways = int'(cfg.num_ways);
    // Victims left in the buffer: each re-read that misses pushes a dirty victim of its own.
    k = (int'(cfg.num_wb) - 2) / 2;
    if (k < 1) k = 1;
    rp = 1 % int'(cfg.num_ports);
    for (int it = 0; it < 2 * iters; it++) begin
      // Fillers: how many write-backs the memory side takes while the DRAM refuses them is not
      // visible from outside, so the count sweeps 2 to 7; where it matches (or exceeds it by
      // no more than the buffer's spare entries) the target victims stay in the buffer.
      nf   = 2 + (it / int'(cfg.num_banks)) % 6;
      bank = it % int'(cfg.num_banks);
      set  = (7 * it) % int'(env.ref_mem.map.sets);
      // Target set and filler sets of the same bank (so that the same manager port takes
      // their write-backs), every way written (dirty).
      lines_of_set(base + 34'(it) * 34'h1_0000, bank, set, nways + k, q);
      lines_of_set(base + 34'(it) * 34'h1_0000, bank, (set + 1) % int'(env.ref_mem.map.sets),
                   nways + nf, f);
      for (int i = 0; i < nways; i++) begin
        submit(no_pf_write(0, q[i], 6'(i % 16)));
        submit(no_pf_write(0, f[i], 6'(i % 16)));
      end
      env.wait_quiet();
      dram_writes(1'b0);
      evict_reads(0, f, nways, nf, 16);
      evict_reads(0, q, nways, k, 24);
      ctrl.wait_cycles(8);
      for (int i = 0; i < nways; i++) submit(no_pf_read(rp, q[i], 6'(32 + i % 16)));
      ctrl.wait_cycles(48);
      dram_writes(1'b1);
      env.wait_quiet();
    end
  endtask

  task victim_remiss_slow(bit [33:0] base);
    bit [33:0] q[$];
    int nways;
    int bank;
    int set;
    int rp;
    nways = int'(cfg.num_ways);
    rp = 1 % int'(cfg.num_ports);
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(SlowWbLat);
    for (int it = 0; it < iters / 2; it++) begin
      bank = it % int'(cfg.num_banks);
      set  = (5 * it + 3) % int'(env.ref_mem.map.sets);
      // Targets (the first nways) and as many new lines of the same set.
      lines_of_set(base + 34'(it) * 34'h1_0000, bank, set, 2 * nways, q);
      for (int i = 0; i < nways; i++) submit(no_pf_write(0, q[i], 6'(i % 16)));
      env.wait_quiet();
      for (int i = nways; i < 2 * nways; i++) submit(no_pf_read(0, q[i], 6'(16 + i % 16)));
      ctrl.wait_cycles(24);
      for (int i = 0; i < nways; i++) submit(no_pf_read(rp, q[i], 6'(32 + i % 16)));
      env.wait_quiet();
    end
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(Lat);
  endtask

  task merge_fill(bit [33:0] base);
    axl_axi_txn w0;
    axl_axi_txn w;
    bit [33:0] l;
    int np;
    int k;
    np = int'(cfg.num_ports);
    for (int it = 0; it < 3 * iters; it++) begin
      l = base + 34'(it);
      w0 = gen.make(AXL_TXN_WRITE, 0, {l, 6'd0}, 0, 3'd2, axl_pkg::AXL_BURST_INCR, 6'd1);
      w0.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      submit(w0);
      while (w0.t_addr < 0) ctrl.wait_cycles(1);
      // The refill goes out a few cycles after the allocation and returns Lat cycles later.
      ctrl.wait_cycles(Lat - 12 + it % 8);
      k = 0;
      for (int c = 0; c < 40; c++) begin
        for (int p = 0; p < np; p++) begin
          w = gen.make(
              AXL_TXN_WRITE,
              p,
              {
                l, 6'(8 + 8 * (k % 7))
              },
              0,
              3'd3,
              axl_pkg::AXL_BURST_INCR,
              6'(2 + p)
          );
          w.fill_payload((k % 3 == 0) ? AXL_STRB_RANDOM : AXL_STRB_FULL);
          submit(w);
          k++;
        end
        ctrl.wait_cycles(1);
      end
      env.wait_quiet();
      submit(gen.line_read(0, l, 6'd3));
      submit(gen.line_read(1 % np, l, 6'd4));
      env.wait_quiet();
    end
  endtask

  task clean_writes(bit [33:0] base);
    bit [33:0] lo;
    bit [33:0] hi;
    int np;
    bit done;
    np = int'(cfg.num_ports);
    // Write-backs are answered late, so that their acknowledgement is long in coming.
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(150);
    for (int it = 0; it < iters / 4 + 1; it++) begin
      lo = base + 34'(it * 2 * CleanLines);
      hi = lo + 34'(CleanLines - 1);
      for (int i = 0; i < CleanLines; i++) submit(no_pf_write(i % np, lo + 34'(i), 6'(i % 16)));
      env.wait_quiet();
      mnt_begin();
      done = 1'b0;
      fork
        begin
          mnt_range(MntClean, lo, hi);
          mnt_wait();
          done = 1'b1;
        end
        begin
          // Live writes to the block while the clean walks it, from every port.
          for (int k = 0; !done && k < 64 * CleanLines; k++) begin
            submit(gen.make(
                   AXL_TXN_WRITE,
                   k % np,
                   {
                     lo + 34'(k % CleanLines), 6'(8 * (k % 8))
                   },
                   0,
                   3'd3,
                   axl_pkg::AXL_BURST_INCR,
                   6'(16 + k % 16)
                   ));
            if (k % np == np - 1) ctrl.wait_cycles(2);
            if (k % 32 == 31) env.wait_open_below(24);
          end
        end
      join
      env.wait_quiet();
      for (int i = 0; i < CleanLines; i++) submit(gen.line_read(i % np, lo + 34'(i), 6'(i % 16)));
      env.wait_quiet();
    end
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(Lat);
  endtask

endclass
