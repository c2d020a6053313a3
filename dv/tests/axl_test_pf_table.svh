// pf_table: a printed table of the prefetcher's hit figure over stream count, demand period,
// stream length, bank placement, direction and stride, with the measurement of perf_prefetch
// (whole-line demand reads, 100-cycle DRAM model, hint normal, register fields at their reset
// values; every read classified by the banks' S3 state through axl_pf_class_mon, figures over
// the reads after each stream's first four lines). It states no target and checks no figure:
// it fails only when a row cannot be measured (a read no bank classified, a row without reads)
// or on a scoreboard or protocol error.
//
// Rows (one sweep per axis around the specification's point of eight ascending streams of 64
// lines at one line per 32 cycles, spread over the banks; not the full cross product, which
// would take several times the run time). Streams start at the first line of a 4 KiB page
// (placement "page") unless the row says otherwise:
//   streams 1, 4, 8, 16 at period 32, 64 lines;
//   periods 16 and 64 with 8 and with 16 streams, 64 lines;
//   lengths 32 and 128 lines with 8 streams at period 32;
//   4 and 8 streams whose lines of one index share a bank (placement "bank"), period 32, 64
//   lines;
//   streams that start at a random line of their page (placement "line", drawn per stream from
//   the seed; the requirement names no start in the page): 8 streams of 64 lines (each that
//   does not start at line 0 crosses one page boundary), 1 and 8 streams of 256 lines (four
//   pages, three or four crossings each), 8 descending streams of 64 lines; and 8 page-aligned
//   streams of 256 lines (three crossings each), period 32;
//   descending streams (1 and 8), period 32, 64 lines;
//   strides 2, 4 and 8 lines (the prefetcher's MaxStride) and 9 (beyond it: no stream is
//   confirmed, the row shows the figure without prefetch), 8 streams, period 32, 64 reads;
//   the MSHR-bound rate of the configuration (below) and half of it, min(8, NumStreams)
//   streams, 64 lines.
// The same rows run on every configuration.
//
// MSHR-bound rate: a prefetched line holds an MSHR from its allocation to its install, at least
// the memory model's 100 cycles plus the refill request and fill install, about 120 cycles;
// prefetches may hold NumMshr - pf_mshr_reserve (reset value NumMshr / 4) MSHRs of each bank.
// Streams of one line per T cycles each need n * 120 / T MSHRs in all, so
// T >= n * 120 / (NumBanks * (NumMshr - NumMshr / 4)): one line per 80 cycles for Controller's
// two streams (4 MSHRs, 3 for prefetches), per 40 cycles for the smoke point's four streams
// (two banks of 8, 6 each), per 20 cycles for Gateway's eight (four banks of 16, 12 each).
class axl_test_pf_table extends axl_test_perf_prefetch;

  localparam int MshrHold = 120;

  function new(axl_env_cfg cfg);
    super.new(cfg, "pf_table");
  endfunction

  virtual function void configure();
    cfg.min_reads = 64;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  function int mshr_period(int n);
    int pf_mshr;
    pf_mshr = int'(cfg.num_banks) * (int'(cfg.num_mshr) - int'(cfg.num_mshr) / 4);
    // Ceiling of n * MshrHold / pf_mshr, in integers of the testbench.
    return (n * MshrHold + pf_mshr - 1) / pf_mshr;
  endfunction

  function row_t mk(int n, int period, int nlines, int step, place_e place = PlacePage);
    row_t r;
    r.nstreams = n;
    r.period = period;
    r.nlines = nlines;
    r.step = step;
    r.place = place;
    r.stagger = 0;
    return r;
  endfunction

  static function string place_name(place_e p);
    case (p)
      PlaceOneBank: return "bank";
      PlaceAnyLine: return "line";
      PlaceNotFirst: return "inner";
      default: return "page";
    endcase
  endfunction

  virtual task body();
    row_t rows[$];
    res_t x;
    int   n8;
    start();
    n8 = (cfg.num_streams < 8) ? int'(cfg.num_streams) : 8;
    rows.push_back(mk(1, 32, 64, 1));
    rows.push_back(mk(4, 32, 64, 1));
    rows.push_back(mk(8, 32, 64, 1));
    rows.push_back(mk(16, 32, 64, 1));
    rows.push_back(mk(8, 16, 64, 1));
    rows.push_back(mk(8, 64, 64, 1));
    rows.push_back(mk(16, 16, 64, 1));
    rows.push_back(mk(16, 64, 64, 1));
    rows.push_back(mk(8, 32, 32, 1));
    rows.push_back(mk(8, 32, 128, 1));
    rows.push_back(mk(4, 32, 64, 1, PlaceOneBank));
    rows.push_back(mk(8, 32, 64, 1, PlaceOneBank));
    rows.push_back(mk(1, 32, 64, -1));
    rows.push_back(mk(8, 32, 64, -1));
    rows.push_back(mk(8, 32, 64, 2));
    rows.push_back(mk(8, 32, 64, 4));
    rows.push_back(mk(8, 32, 64, 8));
    rows.push_back(mk(8, 32, 64, 9));
    rows.push_back(mk(8, 32, 64, 1, PlaceAnyLine));
    rows.push_back(mk(8, 32, 256, 1));
    rows.push_back(mk(1, 32, 256, 1, PlaceAnyLine));
    rows.push_back(mk(8, 32, 256, 1, PlaceAnyLine));
    rows.push_back(mk(8, 32, 64, -1, PlaceAnyLine));
    rows.push_back(mk(n8, mshr_period(n8), 64, 1));
    rows.push_back(mk(n8, 2 * mshr_period(n8), 64, 1));
    $display("PFTABLE cfg=%s banks=%0d mshr=%0d pf_streams=%0d mshr_bound_period=%0d",
             cfg.cfg_name, cfg.num_banks, cfg.num_mshr, cfg.num_streams, mshr_period(n8));
    $display("PFTABLE %7s %6s %5s %4s %5s %5s %8s %8s %8s %8s %8s %7s", "streams", "period",
             "lines", "step", "place", "reads", "resident", "pf_mshr", "dm_mshr", "miss",
             "latency", "cycles");
    foreach (rows[i]) begin
      run_row(rows[i], x);
      $display("PFTABLE %7d %6d %5d %4d %5s %5d %7.1f%% %7.1f%% %7.1f%% %7.1f%% %7.1f%% %7d",
               rows[i].nstreams, rows[i].period, rows[i].nlines, rows[i].step, place_name(
               rows[i].place), x.n, share(x.resident, x.n), share(x.pf_mshr, x.n), share(
               x.dm_mshr, x.n), share(x.miss, x.n), share(x.lat_hit, x.n), x.cycles);
    end
  endtask

endclass
