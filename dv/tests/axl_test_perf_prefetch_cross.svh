// perf_prefetch_cross: the specification's prefetch point (Gateway, eight concurrent ascending
// streams, at least 90% of the demand reads hit after each stream's first four lines) with
// streams that cross a 4 KiB page, which the requirement does not exclude. Register fields at
// reset (CTRL.PF_ENABLE = 1, checked), DRAM models with a fixed 100-cycle latency, in order.
// Stream s (0 to 7) reads whole lines (INCR, four 128-bit beats on Gateway, AxUSER hint normal,
// ID s, port s mod NumPorts) at lines B_s + i, i = 0 to 63, read i submitted at cycle
// 32 i + 4 s; B_s is a line of its own 4 KiB page other than the first, drawn from the seed,
// the pages 1 MiB apart, so every stream crosses one page boundary.
// Measurement, independent of the cache's state: a read hits when its first R beat comes
// within 12 cycles of its AR handshake, both seen at the port (the specification's 9-cycle hit
// latency plus 3; a port's two streams are 16 cycles apart, so a hit's beats never queue behind
// the other's). Counted: the 8 x 60 = 480 reads after each stream's first four lines (another
// count fails). The banks' S3 classes (axl_pf_class_mon) are printed for information; a read no
// bank classified fails. PERF prefetch_hit_cross, target >= 90% on Gateway (perf_verdict); the
// scoreboard checks every read's data. Listed for Gateway only: Controller (two stream entries,
// one bank of four MSHRs) and the smoke point (four entries, two banks of eight) have fewer
// entries than streams and an MSHR-bound rate below one line per 32 cycles per stream
// (doc/test_plan.rst, "MSHR-bound rate"); their figure (no target) says nothing of crossings.
class axl_test_perf_prefetch_cross extends axl_test_perf_prefetch;

  localparam int NumCross = 8;
  localparam int CrossLines = 64;

  function new(axl_env_cfg cfg);
    super.new(cfg, "perf_prefetch_cross");
    hit_cycles = 12;
  endfunction

  virtual task body();
    row_t r;
    res_t x;
    real  pct;
    int   n_exp;
    start();
    r.nstreams = NumCross;
    r.period = 32;
    r.nlines = CrossLines;
    r.step = 1;
    r.place = PlaceNotFirst;
    r.stagger = 4;
    run_row(r, x);
    n_exp = NumCross * (CrossLines - SkipLines);
    if (x.n != n_exp) fail($sformatf("%0d reads measured, expected %0d", x.n, n_exp));
    pct = share(x.lat_hit, x.n);
    $display("%s: %0d streams of %0d lines, each crossing one 4 KiB page boundary, one line per",
             name, r.nstreams, r.nlines);
    $display("%s: %0d cycles per stream, streams %0d cycles apart", name, r.period, r.stagger);
    $display("%s: after each stream's first %0d lines: %0d of %0d reads hit (first R beat within",
             name, SkipLines, x.lat_hit, x.n);
    $display("%s: %0d cycles of AR), %0.3f%%; specification target %0.1f%%", name, hit_cycles, pct,
             Target);
    $display("%s: banks' S3 state (information): %0d resident, %0d in flight on a prefetch MSHR,",
             name, x.resident, x.pf_mshr);
    $display("%s:   %0d in flight on a demand MSHR, %0d misses", name, x.dm_mshr, x.miss);
    late_reads(r);
    perf_line("prefetch_hit_cross", pct, $sformatf("percent_at_%0d_cycles_per_line", r.period),
              1'b1, Target);
  endtask

  // Per stream, the counted reads that did not hit: read index i and AR-to-first-beat cycles,
  // with the index of the stream's first read in the page after (64 less its start line).
  function void late_reads(row_t r);
    string late[];
    int cnt[];
    int start[];
    int s;
    late  = new[r.nstreams];
    cnt   = new[r.nstreams];
    start = new[r.nstreams];
    foreach (reads[k]) begin
      s = int'(reads[k].id);
      if (cnt[s] == 0) start[s] = (int'(reads[k].addr[11:6]) - SkipLines) & 63;
      if (int'(reads[k].t_first - reads[k].t_addr) > hit_cycles) begin
        late[s] = {
          late[s],
          $sformatf(" %0d(%0d)", cnt[s] + SkipLines, int'(reads[k].t_first - reads[k].t_addr))
        };
      end
      cnt[s]++;
    end
    for (int k = 0; k < r.nstreams; k++) begin
      $display("%s: stream %0d, next page from read %0d, reads over %0d cycles:%s", name, k,
               64 - start[k], hit_cycles, late[k]);
    end
  endfunction

endclass
