// race_spm: ways moved to the scratchpad while they hold dirty lines (a race of the
// specification), by construction, following the architecture's "Maintenance barrier and way-mask
// commands": a change of SPM_WAYS is drained by hardware (a clean-and-invalidate by way mask of
// the ways that move, beside live traffic, then the drain-done interrupt). Every way that will
// move is filled with dirty lines in a block of sets of every bank; those ways are taken out of
// every partition (registers document: a scratchpad way may not be in a partition); SPM_WAYS is
// written with no software clean before it, while every port keeps reading and writing
// cacheable lines of the same sets (they allocate into the remaining ways). When DRAIN_BUSY has
// fallen, every dirtied line is read back (its data must have been written back by the drain)
// and the DRAM holds each line's value; then the ways return (SPM_WAYS = 0) and the partitions
// are restored. The race monitor counts each dirty line the drain pushes from a moving way
// (cg_race spm_drain_dirty). The block has at least MinSets sets per bank, more where fewer
// would leave fewer than MinPushes dirty lines in the moving ways (banks times half the ways
// per set: 2 on the Controller, so all of its 64 sets), and at most every set of the bank.
class axl_test_race_spm extends axl_test_feat_base;

  localparam int MinSets = 8;  // sets of each bank filled with dirty lines, at least
  localparam int MinPushes = 128;  // dirty lines in the moving ways, at least (set count allowing)

  int num_sets;  // sets of each bank filled with dirty lines
  int bank_sets;  // sets per bank

  function new(axl_env_cfg cfg);
    super.new("race_spm", cfg);
  endfunction

  virtual function void configure();
    int per_set;
    bank_sets = int'(cfg.cache_bytes / (64 * cfg.num_banks * cfg.num_ways));
    per_set   = int'(cfg.num_banks * cfg.num_ways / 2);
    num_sets  = (MinPushes + per_set - 1) / per_set;
    if (num_sets < MinSets) num_sets = MinSets;
    if (num_sets > bank_sets) num_sets = bank_sets;
    cfg.min_reads = num_sets * int'(cfg.num_banks) * int'(cfg.num_ways) / 2;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  virtual task body();
    bit [33:0] dirty[$];
    bit [33:0] live[$];
    bit [33:0] q[$];
    bit [15:0] w_mask;
    bit [31:0] part[8];
    bit [31:0] d;
    bit done;
    int np;
    np = int'(cfg.num_ports);
    apb_start();
    // The upper half of the ways moves.
    w_mask = all_ways() & ~16'((32'(1) << (cfg.num_ways / 2)) - 1);
    for (int b = 0; b < int'(cfg.num_banks); b++) begin
      // Sets 5 * s + 1 modulo the (power-of-two) set count: distinct for s below it.
      for (int s = 0; s < num_sets; s++) begin
        lines_of_set(34'h0340_0000, b, (5 * s + 1) % bank_sets, int'(cfg.num_ways), q);
        foreach (q[i]) dirty.push_back(q[i]);
        lines_of_set(34'h0348_0000, b, (5 * s + 1) % bank_sets, int'(cfg.num_ways), q);
        foreach (q[i]) live.push_back(q[i]);
      end
    end
    foreach (dirty[i]) begin
      submit(gen.line_write(i % np, dirty[i], 6'(i % 8)));
      if (i % 32 == 31) env.wait_open_below(16);
    end
    env.wait_quiet();
    for (int n = 0; n < int'(cfg.num_parts); n++) begin
      reg_rd(RegPartWays0 + 12'(4 * n), part[n]);
      reg_wr(RegPartWays0 + 12'(4 * n), part[n] & ~32'(w_mask));
    end
    done = 1'b0;
    fork
      begin
        reg_wr(RegSpmWays, 32'(w_mask));
        reg_rd(RegSpmWays, d);
        if (d != {16'd0, w_mask}) fail($sformatf("SPM_WAYS reads %h, written %h", d, w_mask));
        wait_drain();
        done = 1'b1;
      end
      begin
        // Live cacheable traffic to the same sets while the drain runs.
        for (int k = 0; !done && k < 64 * live.size(); k++) begin
          if (k % 2 == 0) submit(gen.line_read(k % np, live[k%live.size()], 6'(8 + k % 8)));
          else submit(gen.line_write(k % np, live[k%live.size()], 6'(16 + k % 8)));
          if (k % 16 == 15) env.wait_open_below(12);
        end
      end
    join
    env.wait_quiet();
    env.ref_mem.map.spm_ways = w_mask;
    void'(check_dram_list(dirty, "after the scratchpad drain"));
    foreach (dirty[i]) begin
      submit(gen.line_read(i % np, dirty[i], 6'(i % 8)));
      if (i % 32 == 31) env.wait_open_below(16);
    end
    env.wait_quiet();
    reg_wr(RegSpmWays, 32'd0);
    wait_drain();
    env.ref_mem.map.spm_ways = '0;
    env.ref_mem.forget_window();
    for (int n = 0; n < int'(cfg.num_parts); n++) reg_wr(RegPartWays0 + 12'(4 * n), part[n]);
  endtask

endclass
