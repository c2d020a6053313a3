// perf_prefetch: concurrent ascending streams of whole-line demand reads against a DRAM model
// with a fixed 100-cycle latency. The specification's target (Gateway, eight streams): at
// least 90% of the demand reads hit after each stream's first four lines.
// Streams: min(8, NumStreams), spread over the ports, each its own ID and 1 MiB region, 64
// lines from a random line of its 4 KiB page (per stream, from the seed; the requirement names
// no start in the page, and a stream that does not start at line 0 runs into the next page),
// one read every 32 cycles (eight streams at that rate need a quarter of Gateway's two manager
// ports; the rate is in the PERF line's unit). Hint normal, CTRL.PF_ENABLE at reset (checked).
// Measurement: the scoreboard checks data only, never hit or miss. Every demand read is
// classified by the cache's own state at its S3 decision, as the passive bank monitor
// axl_pf_class_mon sees it (axl_pf_class_log): resident (tag hit), in flight on an MSHR opened
// by a prefetch or by a demand access, or miss. The figure is the resident share of the reads
// after each stream's first four lines (an in-flight hit is not a hit for the target, as the
// architecture defines it). For comparison the test also prints the count by bus latency (first
// R beat within 18 cycles of the AR, twice the specification's hit latency), which R-channel
// queueing of several streams on one port pushes below the resident count. A missed target
// fails the test as axl_test_base::perf_verdict rules; a read that no bank classified, or no
// read measured, fails it too.
class axl_test_perf_prefetch extends axl_test_feat_base;

  localparam int MemLat = 100;
  localparam int SkipLines = 4;
  localparam real Target = 90.0;
  localparam bit [33:0] Base = 34'h0180_0000;  // byte address 0x60_0000_0000
  localparam bit [33:0] StreamSpan = 34'h4000;  // lines between streams (1 MiB)

  // Placement of the streams' first lines: each at the first line of its 4 KiB page (spread
  // over the banks by the hash); moved by whole pages so that their lines of one index share a
  // bank; at a random line of its page; at a random line of its page other than the first (a
  // stream of up to 64 lines then crosses exactly one page boundary).
  typedef enum int {
    PlacePage,
    PlaceOneBank,
    PlaceAnyLine,
    PlaceNotFirst
  } place_e;

  // One measurement: streams, demand period, lines per stream, line step of every stream,
  // placement, and the cycles between the starts of consecutive streams.
  typedef struct {
    int nstreams;
    int period;
    int nlines;
    int step;
    place_e place;
    int stagger;
  } row_t;

  typedef struct {
    int n;
    int resident;
    int pf_mshr;
    int dm_mshr;
    int miss;
    int none;
    int lat_hit;
    longint cycles;
  } res_t;

  axl_axi_txn reads[$];
  axl_pf_class_log::class_e cls[$];  // S3 class of each of `reads`, filled by run_row
  bit [33:0] row_base;  // region of the current row; every row reads lines never read before
  int hit_cycles;  // bus-latency bound of the latency count (AR handshake to first R beat)

  function new(axl_env_cfg cfg, string test_name = "perf_prefetch");
    super.new(test_name, cfg);
    row_base   = Base;
    hit_cycles = 18;
  endfunction

  virtual function void configure();
    cfg.min_reads = 64;
    cfg.watchdog_cycles = 400_000;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    foreach (env.dram[m]) env.dram[m].set_fixed_latency(MemLat);
  endfunction

  // Reset value of CTRL, and a read outside the stream regions without prefetch training: the
  // banks accept nothing during their reset sweep (Sets * Ways cycles), so the streams start at
  // their stated demand rate instead of queueing behind the sweep.
  task start();
    bit [31:0] d;
    axl_axi_txn w;
    apb_start();
    reg_rd(RegCtrl, d);
    if (d != 32'h1) fail($sformatf("CTRL reads %h after reset, expected PF_ENABLE only", d));
    w = gen.line_read(0, Base - 34'h1_0000, 6'd63);
    w.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
    submit(w);
    env.wait_quiet();
  endtask

  virtual task body();
    row_t r;
    res_t x;
    real  pct;
    real  lat_pct;
    start();
    r.nstreams = (cfg.num_streams < 8) ? int'(cfg.num_streams) : 8;
    r.period = 32;
    r.nlines = 64;
    r.step = 1;
    r.place = PlaceAnyLine;
    r.stagger = 0;
    run_row(r, x);
    pct = share(x.resident, x.n);
    lat_pct = share(x.lat_hit, x.n);
    $display("%s: %0d streams of %0d lines, one line per %0d cycles per stream, %0d demand reads",
             name, r.nstreams, r.nlines, r.period, x.n);
    $display("%s: after each stream's first %0d lines, by the banks' S3 state:", name, SkipLines);
    $display("%s:   %0d resident hits, %0d in flight on a prefetch MSHR,", name, x.resident,
             x.pf_mshr);
    $display("%s:   %0d in flight on a demand MSHR, %0d misses", name, x.dm_mshr, x.miss);
    $display("%s: by bus latency (first beat within %0d cycles of AR): %0d hits, %0.3f%%", name,
             hit_cycles, x.lat_hit, lat_pct);
    $display("%s: specification target %0.1f%% resident hits; project goal 97%%", name, Target);
    perf_line("prefetch_hit", pct, $sformatf("percent_at_%0d_cycles_per_line", r.period), 1'b1,
              Target);
  endtask

  static function real share(int k, int n);
    return (n == 0) ? 0.0 : 100.0 * real'(k) / real'(n);
  endfunction

  // Runs one row in a fresh region and classifies its reads after each stream's first
  // SkipLines. Fails the test when a read was never classified or nothing was measured.
  task run_row(row_t r, output res_t x);
    bit [33:0] first[];
    longint t0;
    first = new[r.nstreams];
    place(r, first);
    reads.delete();
    t0 = ctrl.cycle;
    fork
      begin
        for (int s = 0; s < r.nstreams; s++) begin
          automatic int ss = s;
          fork
            stream(ss, r, first[ss]);
          join_none
        end
        wait fork;
      end
    join
    env.wait_quiet();
    x = '{default: 0};
    x.cycles = ctrl.cycle - t0;
    cls.delete();
    foreach (reads[i]) begin
      axl_pf_class_log::class_e c;
      c = axl_pf_class_log::take(reads[i].addr[39:6]);
      cls.push_back(c);
      x.n++;
      case (c)
        axl_pf_class_log::ClassResident: x.resident++;
        axl_pf_class_log::ClassPfMshr: x.pf_mshr++;
        axl_pf_class_log::ClassDmMshr: x.dm_mshr++;
        axl_pf_class_log::ClassMiss: x.miss++;
        default: x.none++;
      endcase
      if (int'(reads[i].t_first - reads[i].t_addr) <= hit_cycles) x.lat_hit++;
    end
    if (x.n == 0) fail("no demand read measured");
    if (x.none != 0) fail($sformatf("%0d demand reads never classified by a bank", x.none));
    if (axl_pf_class_log::n_disagree != 0) begin
      $display("%s: %0d S3 decisions so far differ from the state the monitor saw", name,
               axl_pf_class_log::n_disagree);
    end
    row_base += 34'(17) * StreamSpan;
  endtask

  static function int iabs(int v);
    return (v < 0) ? -v : v;
  endfunction

  // First line of every stream. Streams are StreamSpan apart (their lines of one index spread
  // over the banks by the hash); PlaceOneBank moves each stream by whole pages until the first
  // line of every stream is in the bank of stream 0's first line, so that (with page-aligned
  // starts, the hash being linear in the line bits) their lines of one index share a bank.
  // PlaceAnyLine and PlaceNotFirst move each stream's start to a line of its page drawn from the
  // seed (0 to 63, or 1 to 63). A descending stream starts at the top of its lines.
  function void place(row_t r, ref bit [33:0] first[]);
    bit [33:0] b;
    int unsigned bank0;
    bank0 = env.ref_mem.map.bank_of(row_base);
    for (int s = 0; s < r.nstreams; s++) begin
      b = row_base + 34'(s) * StreamSpan;
      if (r.place == PlaceAnyLine) b += 34'($urandom_range(63, 0));
      if (r.place == PlaceNotFirst) b += 34'($urandom_range(63, 1));
      if (r.place == PlaceOneBank) begin
        for (int k = 0; k < 64; k++) begin
          if (env.ref_mem.map.bank_of(b) == bank0) break;
          b += 34'd64;
        end
        if (env.ref_mem.map.bank_of(b) != bank0) fail("no page in the bank of stream 0 found");
      end
      if (r.step < 0) b += 34'((r.nlines - 1) * iabs(r.step));
      first[s] = b;
    end
    if (r.place == PlaceAnyLine || r.place == PlaceNotFirst) begin
      string offs;
      offs = "";
      foreach (first[s]) offs = {offs, $sformatf(" %0d", int'(first[s][5:0]))};
      $display("%s: line of each stream's start in its page:%s", name, offs);
    end
  endfunction

  // Stream `s`: its first read `s * stagger` cycles after the row starts, then one every period.
  task stream(int s, row_t r, bit [33:0] first);
    axl_axi_txn t;
    bit [33:0] l;
    l = first;
    if (s * r.stagger > 0) ctrl.wait_cycles(s * r.stagger);
    for (int i = 0; i < r.nlines; i++) begin
      t = gen.line_read(s % int'(cfg.num_ports), l, 6'(s));
      t.user = {2'(axl_pkg::AXL_PF_NORMAL), 3'd0};
      submit(t);
      if (i >= SkipLines) reads.push_back(t);
      l = l + 34'(r.step);
      ctrl.wait_cycles(r.period);
    end
  endtask

endclass
