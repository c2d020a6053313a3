// perf_prefetch_cross: the specification's prefetch point (Gateway, eight concurrent ascending
// streams, at least 90% of the demand reads hit after each stream's first four lines) with
// streams that cross a 4 KiB page, which the requirement does not exclude.
//
// Register fields at their reset values (CTRL.PF_ENABLE = 1, checked), DRAM models with a fixed
// 100-cycle read latency, in order. Stream s (s = 0 to 7) reads whole lines (INCR, one line of
// port beats, AxUSER hint normal, partition 0, ID s, port s mod NumPorts) at lines B_s + i,
// i = 0 to 63, the read of line i submitted at cycle 32 i + 4 s of the run; B_s is a line of its
// own 4 KiB page other than the page's first, drawn from the seed, and the pages are 1 MiB
// apart, so every stream crosses exactly one page boundary.
//
// Measurement, independent of the cache's state: a read is a hit when its first R beat comes
// within 12 cycles of its AR handshake, both seen at the port by the driver (the specification's
// 9-cycle hit latency and 3 cycles of margin; the two streams of a port are 16 cycles apart, so
// a hit's four beats never wait for the other stream's). Counted: the 8 x 60 = 480 reads after
// each stream's first four lines. The test prints the banks' S3 classification of the same
// reads (axl_pf_class_mon) for information and fails when a read was classified by no bank.
// PERF prefetch_hit_cross, target >= 90% on Gateway (axl_test_base::perf_verdict); the
// scoreboard checks the data of every read. Listed for Gateway only: on Controller (two stream
// entries, four MSHRs) and the smoke point the rate is beyond the MSHR bound (doc/pf.rst).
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
    perf_line("prefetch_hit_cross", pct, $sformatf("percent_at_%0d_cycles_per_line", r.period),
              1'b1, Target);
  endtask

endclass
