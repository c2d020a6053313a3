// Test base: builds the environment, resets the design, runs the test's body under a cycle
// watchdog, waits until every submitted transaction has completed and every read has been
// checked, and prints the verdict.
//
// "TEST PASSED" is printed only when every submitted transaction completed (or, in a test that
// resets under traffic, was dropped by that reset), the scoreboard found no mismatch and
// checked at least cfg.min_reads reads, the DRAM models found no protocol violation, and the
// test's own checks (check()) hold. Anything else prints "TEST FAILED" with the reasons.
class axl_test_base;

  string name;
  axl_env_cfg cfg;
  axl_env env;
  axl_conflict_pool pool;
  axl_txn_gen gen;
  virtual axl_tb_ctrl_if ctrl;
  bit allow_drops;  // a reset under traffic may drop transactions in flight
  bit streaming;  // stream_random is submitting
  int n_streamed;  // transactions submitted by stream_random so far
  string fail_msgs[$];  // failures of the test's own checks

  function new(string test_name, axl_env_cfg env_cfg);
    name = test_name;
    cfg = env_cfg;
    ctrl = cfg.ctrl_vif;
    allow_drops = 1'b0;
    streaming = 1'b0;
    n_streamed = 0;
  endfunction

  // Knobs of the configuration before the environment is built.
  virtual function void configure();
  endfunction

  // Knobs of the built components (drivers, DRAM models, generator).
  virtual function void configure_env();
  endfunction

  // The test's stimulus.
  virtual task body();
  endtask

  // Checks of the test itself, after the traffic; failures go to fail_msgs.
  virtual function void check();
  endfunction

  function void fail(string msg);
    fail_msgs.push_back(msg);
    $display("[%0t] %s: CHECK FAILED: %s", $time, name, msg);
  endfunction

  // The default pool: four hot set indices with 1.5 times as many lines as the cache has ways
  // over all banks, and 256 cold lines over twice the capacity.
  virtual function void build_pool();
    pool = new(
        env.ref_mem.map,
        40'h00_8000_0000,
        4,
        int'(cfg.num_ways * cfg.num_banks * 3 / 2) + 4,
        256,
        40'(2 * cfg.cache_bytes)
    );
  endfunction

  task run_test();
    configure();
    env = new(cfg);
    build_pool();
    gen = new(cfg, pool);
    configure_env();
    $display("%s: seed %0d, %s", name, cfg.seed, cfg.sprint());
    env.start();
    fork
      watchdog();
    join_none
    reset_dut(16);
    body();
    env.wait_quiet();
    ctrl.wait_cycles(16);
    finish();
  endtask

  // Asserts both resets for `cycles` core cycles, releases them away from the clock edges, and
  // gives the design the same number of cycles before traffic.
  task reset_dut(int cycles);
    @(negedge ctrl.clk);
    ctrl.rst_n   = 1'b0;
    ctrl.presetn = 1'b0;
    ctrl.wait_cycles(cycles);
    ctrl.rst_n = 1'b1;
    @(negedge ctrl.pclk);
    ctrl.presetn = 1'b1;
    ctrl.wait_cycles(cycles);
  endtask

  task watchdog();
    ctrl.wait_cycles(int'(cfg.watchdog_cycles));
    $display("[%0t] %s: watchdog: %0d cycles, %0d transactions still open", $time, name,
             cfg.watchdog_cycles, env.n_open());
    env.sb.report();
    $display("TEST FAILED: %s: watchdog expired", name);
    $finish;
  endtask

  // Submits and waits for completion (or drop by a reset).
  task do_txn(axl_axi_txn t);
    env.submit(t);
    while (!t.done && !t.dropped) ctrl.wait_cycles(1);
  endtask

  // Submits without waiting.
  function void submit(axl_axi_txn t);
    env.submit(t);
  endfunction

  // Random traffic: `n` transactions from the generator over all ports, keeping at most
  // `depth` submitted and not yet issued per port so that the ports stay busy together.
  task stream_random(int n, int depth);
    int sent;
    sent = 0;
    streaming = 1'b1;
    while (sent < n) begin
      for (int p = 0; p < int'(cfg.num_ports) && sent < n; p++) begin
        if (env.drv[p].pending() < depth) begin
          submit(gen.rand_txn(p));
          sent++;
          n_streamed++;
        end
      end
      ctrl.wait_cycles(1);
    end
    streaming = 1'b0;
  endtask

  // Reads back every line of the pool from rotating ports: lost write-backs and stale lines
  // show up as mismatches.
  task sweep_pool();
    bit [33:0] lines[$];
    int p;
    pool.all_lines(lines);
    p = 0;
    foreach (lines[i]) begin
      submit(gen.line_read(p, lines[i], 6'(i % 8)));
      p = (p + 1) % int'(cfg.num_ports);
      if (i % 64 == 63) env.wait_open_below(32);
    end
    env.wait_quiet();
  endtask

  function void finish();
    string why[$];
    check();
    env.sb.report();
    foreach (env.drv[p]) begin
      $display("%s: port %0d: submitted %0d, completed %0d, dropped %0d, max reads %0d writes %0d",
               name, p, env.drv[p].n_submitted, env.drv[p].n_done, env.drv[p].n_dropped,
               env.drv[p].max_rd_seen, env.drv[p].max_wr_seen);
    end
    foreach (env.dram[m]) begin
      $display("%s: DRAM %0d: reads %0d, writes %0d, R beats %0d, W beats %0d", name, m,
               env.dram[m].n_reads, env.dram[m].n_writes, env.dram[m].n_r_beats,
               env.dram[m].n_w_beats);
    end
    if (env.n_open() != 0) why.push_back($sformatf("%0d transactions not completed", env.n_open()));
    if (!allow_drops && env.n_dropped() != 0) begin
      why.push_back($sformatf("%0d transactions dropped", env.n_dropped()));
    end
    if (env.sb.n_errors != 0)
      why.push_back($sformatf("%0d scoreboard mismatches", env.sb.n_errors));
    if (env.sb.n_reads_checked < cfg.min_reads) begin
      why.push_back(
          $sformatf(
          "only %0d reads checked, at least %0d needed", env.sb.n_reads_checked, cfg.min_reads));
    end
    if (!env.sb.idle()) why.push_back("scoreboard still holds unchecked transactions");
    if (env.n_dram_errors() != 0) begin
      why.push_back($sformatf("%0d DRAM-side protocol violations", env.n_dram_errors()));
    end
    foreach (fail_msgs[i]) why.push_back(fail_msgs[i]);
    if (why.size() == 0) begin
      $display("TEST PASSED: %s (seed %0d)", name, cfg.seed);
    end else begin
      foreach (why[i]) $display("%s: %s", name, why[i]);
      $display("TEST FAILED: %s (seed %0d)", name, cfg.seed);
    end
  endfunction

  // Prints the one performance line of a performance test, in the one format of the suite:
  //   PERF name=<name> value=<v> unit=<unit> target=<op><t> cfg=<configuration> status=<s>
  // The specification states its performance targets for the Gateway configuration only, so
  // elsewhere the figure is printed with target=none and status=INFO. On Gateway `ge` is 1 for
  // a lower bound (value >= target) and 0 for an upper bound (value <= target); status is MET
  // or MISSED, and perf_verdict decides whether the test fails.
  function void perf_line(string pname, real value, string unit, bit ge, real target);
    string tgt;
    string status;
    if (cfg.cfg_name != "gateway") begin
      tgt = "none";
      status = "INFO";
    end else begin
      tgt = $sformatf("%s%0.3f", ge ? ">=" : "<=", target);
      if (ge ? (value >= target) : (value <= target)) status = "MET";
      else status = "MISSED";
    end
    $display("PERF name=%s value=%0.3f unit=%s target=%s cfg=%s status=%s", pname, value, unit,
             tgt, cfg.cfg_name, status);
    if (status != "INFO") perf_verdict(pname, status == "MET");
  endfunction

  // A missed target fails the test unless doc/known_issues.rst lists it (section "Performance
  // targets missed", a row whose first column is ``<configuration>/<PERF name>``); a figure
  // that met its target in the last release (dv/tests/perf_release.tsv) and misses it now fails
  // whether listed or not; a listed miss that is met fails too (the row is to be removed). A
  // file that cannot be read fails the test. Both files are read from the working folder of
  // the run (the repository root).
  function void perf_verdict(string pname, bit met);
    string key;
    string rel;
    bit listed;
    key = {cfg.cfg_name, "/", pname};
    if (!perf_read_release(cfg.cfg_name, pname, rel)) return;
    if (!perf_read_known(key, listed)) return;
    if (met) begin
      if (listed)
        fail($sformatf(
             "%s is listed as a missed target in %s but met: remove the row", key, KnownIssuesFile
             ));
    end else if (rel != "") begin
      fail($sformatf(
           "%s missed its target, which it met in the last release (%s in %s)",
           key,
           rel,
           PerfReleaseFile
           ));
    end else if (!listed) begin
      fail($sformatf(
           "%s missed its target and %s does not list it (\"Performance targets missed\")",
           key,
           KnownIssuesFile
           ));
    end else begin
      $display("%s: %s: target missed, a known miss listed in %s", name, key, KnownIssuesFile);
    end
  endfunction

  localparam string PerfReleaseFile = "dv/tests/perf_release.tsv";
  localparam string KnownIssuesFile = "doc/known_issues.rst";

  // Text of `s` without trailing white space and line end.
  static function string rtrim(string s);
    int n;
    n = s.len();
    while (n > 0 && (s[n-1] == "\n" || s[n-1] == "\r" || s[n-1] == " " || s[n-1] == "\t")) n--;
    return (n == 0) ? "" : s.substr(0, n - 1);
  endfunction

  // Index of `pat` in `s` from `from` on, -1 when absent.
  static function int find_str(string s, string pat, int from = 0);
    for (int i = from; i + pat.len() <= s.len(); i++) begin
      if (s.substr(i, i + pat.len() - 1) == pat) return i;
    end
    return -1;
  endfunction

  // The last-release figure of `pname` on `cfgn` (empty when not listed); 0 when the table
  // cannot be read or has a line that does not parse.
  function bit perf_read_release(string cfgn, string pname, output string fig);
    int fd;
    string l;
    string c;
    string n;
    string v;
    fig = "";
    fd  = $fopen(PerfReleaseFile, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", PerfReleaseFile));
      return 1'b0;
    end
    while ($fgets(
        l, fd
    ) != 0) begin
      l = rtrim(l);
      if (l == "" || l[0] == "#") continue;
      if ($sscanf(l, "%s %s %s", c, n, v) != 3) begin
        fail($sformatf("%s: line not parsed: %s", PerfReleaseFile, l));
        $fclose(fd);
        return 1'b0;
      end
      if (c == cfgn && n == pname) fig = v;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Whether the section "Performance targets missed" of doc/known_issues.rst has a row whose
  // first column is ``key``; 0 when the file or the section cannot be found.
  function bit perf_read_known(string key, output bit listed);
    int fd;
    int k;
    int e;
    bit in_sec;
    bit found_sec;
    string l;
    string prev;
    listed = 1'b0;
    fd = $fopen(KnownIssuesFile, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", KnownIssuesFile));
      return 1'b0;
    end
    in_sec = 1'b0;
    found_sec = 1'b0;
    prev = "";
    while ($fgets(
        l, fd
    ) != 0) begin
      l = rtrim(l);
      // A section title is the line above an underline of at least four '-', '=' or '~'.
      if (l.len() >= 4 && (l[0] == "-" || l[0] == "=" || l[0] == "~") && is_rule(l)) begin
        in_sec = (prev == "Performance targets missed");
        if (in_sec) found_sec = 1'b1;
      end
      if (in_sec) begin
        k = find_str(l, "* - ``");
        if (k >= 0) begin
          e = find_str(l, "``", k + 6);
          if (e > k + 6 && l.substr(k + 6, e - 1) == key) listed = 1'b1;
        end
      end
      prev = l;
    end
    $fclose(fd);
    if (!found_sec) begin
      fail($sformatf("%s has no section \"Performance targets missed\"", KnownIssuesFile));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Whether `l` is one character repeated (a section underline).
  static function bit is_rule(string l);
    for (int i = 1; i < l.len(); i++) if (l[i] != l[0]) return 1'b0;
    return 1'b1;
  endfunction

endclass
