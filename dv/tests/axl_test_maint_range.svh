// maint_range: range maintenance commands (maintenance document, "Scopes", "Large ranges";
// registers document, "Maintenance command and interrupt") at the sizes where a walk changes:
// one line, the cache's line count plus one (larger than the cache) and four times the cache
// (where the cache has at most 1,024 lines: a walk by line costs a cycle per line), each as
// clean, invalidate and clean-and-invalidate, beside live writes. The result of a
// command does not depend on how the engine walks the range, so the test holds for a walk by
// line and for a filtered walk of the cache.
//
// The cache is emptied (whole-cache clean and invalidate) first, and after each case where it
// has at most 2,048 lines. For each size and operation a
// fresh region holds the range [lo, hi]; lines inside it (lo and hi among them, the others
// spread over the range) and the lines just outside it (lo - 1 and hi + 1) are written
// (dirty), at most half the ways of a set each, so that nothing is evicted. While the command
// runs, every port keeps writing the outside neighbours (lo - 8 to lo - 1, hi + 1 to hi + 8).
// Then, with no traffic in flight:
// - clean: the DRAM models hold the model's data for every line inside; no outside line was
//   written back (its DRAM bytes are the initial content); every line reads back the model's
//   data (scoreboard);
// - invalidate: the DRAM content of the inside lines was changed behind the cache before the
//   command (the model takes the new content): no inside line was written back (DRAM still
//   holds the new content) and each reads the new content, so its dirty copy was dropped; the
//   outside lines were neither written back nor dropped (they read the written data);
// - clean and invalidate: the DRAM holds the model's data for every inside line; then its DRAM
//   content is changed and each reads the new content (dropped); the outside lines as for
//   invalidate.
class axl_test_maint_range extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0400_0000;  // byte address 0x1_0000_0000_00
  localparam int NIn = 12;  // written lines inside a range (lo and hi included)
  localparam int Halo = 8;  // outside neighbours written during the command

  int unsigned n_lines;  // lines of the cache
  int region_k;
  bit live;  // the live writes run

  function new(axl_env_cfg cfg);
    super.new("maint_range", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 100;
    cfg.watchdog_cycles = 6_000_000;
  endfunction

  function bit [4:0] no_pf();
    return {2'(axl_pkg::AXL_PF_NONE), 3'd0};
  endfunction

  function axl_axi_txn wr(int p, bit [33:0] l, bit [5:0] id);
    axl_axi_txn t;
    t = gen.line_write(p, l, id);
    t.user = no_pf();
    return t;
  endfunction

  function axl_axi_txn rd(int p, bit [33:0] l, bit [5:0] id);
    axl_axi_txn t;
    t = gen.line_read(p, l, id);
    t.user = no_pf();
    return t;
  endfunction

  // Whether `l` may be added without putting more than half the ways of a set into `q`.
  function bit set_room(bit [33:0] l, ref bit [33:0] q[$]);
    int n;
    int lim;
    lim = (cfg.num_ways > 2) ? int'(cfg.num_ways) / 2 : 1;
    n   = 0;
    foreach (q[i]) begin
      if (env.ref_mem.map.bank_of(
              q[i]
          ) == env.ref_mem.map.bank_of(
              l
          ) && env.ref_mem.map.set_of(
              q[i]
          ) == env.ref_mem.map.set_of(
              l
          ))
        n++;
    end
    return n < lim;
  endfunction

  // Lines inside [lo, hi]: lo, hi and up to NIn - 2 more spread over the range.
  function void inside_lines(bit [33:0] lo, bit [33:0] hi, ref bit [33:0] all[$],
                             ref bit [33:0] q[$]);
    bit [33:0] step;
    bit [33:0] l;
    q.delete();
    q.push_back(lo);
    all.push_back(lo);
    if (hi == lo) return;
    if (set_room(hi, all)) begin
      q.push_back(hi);
      all.push_back(hi);
    end
    step = (hi - lo) / 34'(NIn);
    if (step == 0) step = 1;
    l = lo + step;
    while (l < hi && q.size() < NIn) begin
      if (set_room(l, all)) begin
        q.push_back(l);
        all.push_back(l);
        l = l + step;
      end else begin
        l = l + 1;
      end
    end
  endfunction

  // DRAM bytes of line `l` still hold the initial content (never written back).
  function void expect_dram_initial(bit [33:0] l, string what);
    bit [39:0] a;
    int bad;
    bad = 0;
    for (int b = 0; b < 64; b++) begin
      a = {l, 6'(b)};
      if (axl_dram_model::read_byte(a) != axl_dv_init_byte(a)) bad++;
    end
    if (bad != 0) fail($sformatf("%s: line %h: %0d DRAM bytes were written back", what, l, bad));
  endfunction

  task read_all(bit [33:0] q[$]);
    foreach (q[i]) submit(rd(i % int'(cfg.num_ports), q[i], 6'(8 + i % 8)));
    env.wait_quiet();
  endtask

  // One command of operation `op` on a range of `size` lines, with the checks of the header.
  task one_case(bit [1:0] op, int unsigned size, string what);
    bit [33:0] lo;
    bit [33:0] hi;
    bit [33:0] all[$];
    bit [33:0] in_q[$];
    bit [33:0] out_q[$];
    bit [33:0] halo[$];
    string tag;
    int np;
    np  = int'(cfg.num_ports);
    tag = $sformatf("%s of %0d lines", what, size);
    lo  = Base + 34'(region_k) * 34'h2_0000 + 34'h100;
    region_k++;
    hi = lo + 34'(size) - 1;
    // The neighbours first, so that the inside lines respect the set limit with them.
    for (int j = 1; j <= Halo; j++) begin
      halo.push_back(lo - 34'(j));
      halo.push_back(hi + 34'(j));
    end
    out_q.push_back(lo - 1);
    out_q.push_back(hi + 1);
    foreach (halo[i]) all.push_back(halo[i]);
    inside_lines(lo, hi, all, in_q);
    foreach (in_q[i]) submit(wr(i % np, in_q[i], 6'(i % 8)));
    foreach (out_q[i]) submit(wr(i % np, out_q[i], 6'(8 + i % 8)));
    env.wait_quiet();
    if (op == MntInval) foreach (in_q[i]) dram_poke_line(in_q[i]);
    live = 1'b1;
    fork
      begin
        int k;
        k = 0;
        while (live) begin
          if (env.drv[k%np].pending() < 2) submit(wr(k % np, halo[k%halo.size()], 6'(16 + k % 8)));
          k++;
          ctrl.wait_cycles(3);
        end
      end
    join_none
    mnt_begin();
    mnt_range(op, lo, hi);
    mnt_wait();
    live = 1'b0;
    env.wait_quiet();
    case (op)
      MntClean: begin
        void'(check_dram_list(in_q, {tag, ": inside lines after the clean"}));
      end
      MntInval: begin
        void'(check_dram_list(in_q, {tag, ": inside lines not written back"}));
      end
      default: begin
        void'(check_dram_list(in_q, {tag, ": inside lines after the clean and invalidate"}));
        foreach (in_q[i]) dram_poke_line(in_q[i]);
      end
    endcase
    foreach (out_q[i]) expect_dram_initial(out_q[i], {tag, ": outside line"});
    foreach (halo[i]) expect_dram_initial(halo[i], {tag, ": neighbour written during it"});
    read_all(in_q);
    read_all(out_q);
    read_all(halo);
    note($sformatf("%s: %0d lines inside checked", tag, in_q.size()));
    // The next case starts from an empty cache, so that its lines are not evicted; with more
    // than 2,048 lines the lines of all cases together fill no set beyond half its ways.
    if (n_lines <= 2048) begin
      mnt_begin();
      mnt_go(MntCleanInval, ScopeAll);
      mnt_wait();
    end
  endtask

  virtual task body();
    int unsigned sizes[3];
    n_lines  = cfg.cache_bytes / 64;
    region_k = 0;
    apb_start();
    mnt_begin();
    mnt_go(MntCleanInval, ScopeAll);
    mnt_wait();
    sizes = '{1, n_lines + 1, 4 * n_lines};
    foreach (sizes[s]) begin
      // A walk by line costs a cycle per line of the range: the range of four times the cache
      // runs only where the cache has at most 1,024 lines (Controller, smoke point).
      if (s == 2 && n_lines > 1024) continue;
      one_case(MntClean, sizes[s], "range clean");
      one_case(MntInval, sizes[s], "range invalidate");
      one_case(MntCleanInval, sizes[s], "range clean and invalidate");
    end
  endtask

endclass
