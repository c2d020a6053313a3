// perf_prefetch_cross: the specification's prefetch point (Gateway, eight concurrent ascending
// streams, at least 90% of the demand reads hit after each stream's first four lines) with
// streams that cross a 4 KiB page, which the requirement does not exclude. Register fields at
// reset (CTRL.PF_ENABLE = 1, checked), DRAM models with a fixed 100-cycle latency, in order.
// Stream s (0 to 7) reads whole lines (INCR, four 128-bit beats on Gateway, AxUSER hint normal,
// ID s, port s mod NumPorts) at lines B_s + i, i = 0 to 63, read i submitted at cycle
// 32 i + 4 s; B_s is a line of its own 4 KiB page other than the first, drawn from the seed,
// the pages 1 MiB apart, so every stream crosses one page boundary.
// Measurement, independent of the cache's state: a read hits when its line was resident at its
// AR handshake at the port, that is when a manager-port read of the line had taken its last R
// beat at a DRAM model (the models' refill record) before that handshake, both times on the
// core-clock count of ctrl.cycle. A read of a resident line is a hit however long it waits
// behind other traffic; a read whose line had no refill before its AR is not. Counted: the
// 8 x 60 = 480 reads after each stream's first four lines (another count fails). Printed for
// information: the banks' S3 classes (axl_pf_class_log) and the reads on which they and the
// refill record disagree, and the reads whose first R beat came within 12 cycles of the AR
// (the specification's 9-cycle hit latency plus 3). A read no bank classified fails. PERF
// prefetch_hit_cross, target >= 90% on Gateway (perf_verdict); the scoreboard checks every
// read's data. Listed for Gateway only: Controller and the smoke point have fewer stream
// entries than streams and an MSHR-bound rate below the test's (doc/test_plan.rst).
class axl_test_perf_prefetch_cross extends axl_test_perf_prefetch;

  localparam int NumCross = 8;
  localparam int CrossLines = 64;

  // Per counted read (in the order of `reads`): its line was resident at its AR handshake; the
  // cycles from the latest refill end of its line to the AR (negative: the refill ended after
  // the AR); its line had a refill record at all.
  bit res_hit[$];
  longint end_to_ar[$];
  bit has_end[$];
  // ctrl.cycle less the own cycle count of each driver and of each DRAM model
  longint off_drv[];
  longint off_dram[];

  function new(axl_env_cfg cfg);
    super.new(cfg, "perf_prefetch_cross");
    hit_cycles = 12;
  endfunction

  virtual task body();
    row_t r;
    res_t x;
    real pct;
    int n_exp;
    int n_hit;
    int n_diff;
    longint min_gap;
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
    align();
    residency(n_hit, n_diff, min_gap);
    pct = share(n_hit, x.n);
    $display("%s: %0d streams of %0d lines, each crossing one 4 KiB page boundary, one line per",
             name, r.nstreams, r.nlines);
    $display("%s: %0d cycles per stream, streams %0d cycles apart", name, r.period, r.stagger);
    $display("%s: after each stream's first %0d lines: %0d of %0d reads hit (line's refill ended",
             name, SkipLines, n_hit, x.n);
    $display("%s: at the DRAM model before the read's AR), %0.3f%%; specification target %0.1f%%",
             name, pct, Target);
    if (n_hit > 0) begin
      $display("%s: least cycles from a hit's refill end to its AR: %0d", name, min_gap);
    end
    $display("%s: banks' S3 state (information): %0d resident, %0d in flight on a prefetch MSHR,",
             name, x.resident, x.pf_mshr);
    $display("%s:   %0d in flight on a demand MSHR, %0d misses; %0d reads classified otherwise",
             name, x.dm_mshr, x.miss, n_diff);
    $display("%s:   by S3 than by the refill record", name);
    $display("%s: by bus latency (information): %0d reads with the first R beat within %0d", name,
             x.lat_hit, hit_cycles);
    $display("%s:   cycles of AR, %0.3f%%", name, share(x.lat_hit, x.n));
    late_reads(r);
    perf_line("prefetch_hit_cross", pct, $sformatf("percent_at_%0d_cycles_per_line", r.period),
              1'b1, Target);
  endtask

  // Offsets of the drivers' and DRAM models' cycle counts from ctrl.cycle, read at a falling
  // edge of clk, when every one of them has counted the rising edge just past. Each counter
  // advances once per rising edge, so the offsets hold for the whole run.
  task align();
    ctrl.wait_cycles(1);
    off_drv  = new[env.drv.size()];
    off_dram = new[env.dram.size()];
    foreach (env.drv[p]) off_drv[p] = ctrl.cycle - env.drv[p].cycle;
    foreach (env.dram[m]) off_dram[m] = ctrl.cycle - env.dram[m].cycle;
  endtask

  // Classifies every counted read by the refill record of every DRAM model: a hit when the
  // latest refill end of its line before its AR handshake exists. Returns the hits, the reads
  // whose S3 class says otherwise (resident and no hit, or a hit and not resident; each is
  // printed) and the least refill-end-to-AR distance of the hits.
  function void residency(output int n_hit, output int n_diff, output longint min_gap);
    bit [33:0] line;
    longint t_ar;
    longint e;
    longint prev_end;
    longint last;
    bit got_prev;
    bit got;
    string why;
    n_hit   = 0;
    n_diff  = 0;
    min_gap = -1;
    res_hit.delete();
    end_to_ar.delete();
    has_end.delete();
    foreach (reads[k]) begin
      line = reads[k].addr[39:6];
      t_ar = reads[k].t_addr + off_drv[reads[k].port];
      got_prev = 1'b0;
      got = 1'b0;
      prev_end = 0;
      last = 0;
      foreach (env.dram[m]) begin
        if (!env.dram[m].rd_end.exists(line)) continue;
        e = env.dram[m].rd_end[line] + off_dram[m];
        if (!got || e > last) last = e;
        got = 1'b1;
        if (e < t_ar && (!got_prev || e > prev_end)) begin
          prev_end = e;
          got_prev = 1'b1;
        end
      end
      res_hit.push_back(got_prev);
      has_end.push_back(got);
      end_to_ar.push_back(got_prev ? t_ar - prev_end : t_ar - last);
      if (got_prev) begin
        n_hit++;
        if (min_gap < 0 || t_ar - prev_end < min_gap) min_gap = t_ar - prev_end;
      end
      if (got_prev != (cls[k] == axl_pf_class_log::ClassResident)) begin
        n_diff++;
        if (!got) why = "no refill";
        else if (end_to_ar[k] >= 0)
          why = $sformatf("refill end %0d cycles before the AR", end_to_ar[k]);
        else why = $sformatf("refill end %0d cycles after the AR", -end_to_ar[k]);
        $display("%s: read of line %h, stream %0d: S3 %s, refill record %s (%s)", name, line,
                 reads[k].id, cls[k].name(), got_prev ? "resident" : "not resident", why);
      end
    end
  endfunction

  // Per stream, the counted reads that did not hit: read index i, then AR-to-first-beat cycles
  // and the cycles from the AR to its line's latest refill end (or "no refill"), with the index
  // of the stream's first read in the page after (64 less its start line).
  function void late_reads(row_t r);
    string late[];
    int cnt[];
    int start[];
    int s;
    string gap;
    late  = new[r.nstreams];
    cnt   = new[r.nstreams];
    start = new[r.nstreams];
    foreach (reads[k]) begin
      s = int'(reads[k].id);
      if (cnt[s] == 0) start[s] = (int'(reads[k].addr[11:6]) - SkipLines) & 63;
      if (!res_hit[k]) begin
        gap = has_end[k] ? $sformatf("+%0d", -end_to_ar[k]) : "no refill";
        late[s] = {
          late[s],
          $sformatf(
              " %0d(%0d, %s)", cnt[s] + SkipLines, int'(reads[k].t_first - reads[k].t_addr), gap
          )
        };
      end
      cnt[s]++;
    end
    for (int k = 0; k < r.nstreams; k++) begin
      $display("%s: stream %0d, next page from read %0d, reads not hit (AR to first beat, AR to",
               name, k, 64 - start[k]);
      $display("%s:   refill end):%s", name, late[k]);
    end
  endfunction

endclass
