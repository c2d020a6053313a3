// Verification environment of Axial-L2C: one requester driver and one passive monitor per
// subordinate port, one DRAM model per manager port, the reference model and the end-to-end
// scoreboard fed by the monitors.
//
// The scoreboard works from the monitors alone (what was on the bus), never from the drivers;
// the drivers' own records serve the completion count of the test and the performance
// figures. The monitors also feed one coverage collector per port.
class axl_env;

  axl_env_cfg cfg;
  axl_axi_driver drv[$];
  axl_axi_monitor mon[$];
  axl_axi_cov cov[$];
  axl_dram_model dram[$];
  axl_ref_mem ref_mem;
  axl_scoreboard sb;
  virtual axl_tb_ctrl_if ctrl;

  // Completed transactions of every port, in completion order, from the drivers.
  axl_axi_txn done_q[$];
  int unsigned n_submitted;

  function new(axl_env_cfg env_cfg);
    axl_axi_driver d;
    axl_axi_monitor m;
    axl_axi_cov c;
    axl_dram_model r;
    cfg  = env_cfg;
    ctrl = cfg.ctrl_vif;
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      d = new(cfg.port_vif[p], p, int'(cfg.port_bytes()));
      m = new(cfg.port_vif[p], p, int'(cfg.port_bytes()));
      c = new(p);
      m.cov = c;
      drv.push_back(d);
      mon.push_back(m);
      cov.push_back(c);
    end
    for (int i = 0; i < int'(cfg.num_mem_ports); i++) begin
      r = new(cfg.mem_vif[i], i, int'(cfg.mem_bytes()));
      dram.push_back(r);
    end
    ref_mem = new(cfg.num_ports, cfg.num_banks, cfg.num_ways, cfg.cache_bytes);
    sb = new(cfg, ref_mem);
    sb.tally_on = 1'b1;
    foreach (mon[p]) begin
      sb.start_mbx[p] = mon[p].start_mbx;
      sb.done_mbx[p]  = mon[p].done_mbx;
    end
    n_submitted = 0;
  endfunction

  // Starts every component; returns at once.
  task start();
    foreach (drv[p]) begin
      automatic int i = p;
      fork
        drv[i].run();
        mon[i].run();
        collect(i);
        count_r(i);
      join_none
    end
    foreach (dram[m]) begin
      automatic int i = m;
      fork
        dram[i].run();
      join_none
    end
    fork
      sb.run();
    join_none
  endtask

  // Counts the R handshakes of port p for the scoreboard's beat accounting, apart from the
  // monitor, on the monitor's sampling (no count while the port's reset is asserted).
  task count_r(int p);
    forever begin
      @(cfg.port_vif[p].mon_cb);
      if (cfg.port_vif[p].mon_cb.rst_n === 1'b1 && cfg.port_vif[p].mon_cb.r_valid === 1'b1 &&
          cfg.port_vif[p].mon_cb.r_ready === 1'b1) begin
        sb.count_r_beat(p);
      end
    end
  endtask

  // Moves the drivers' completed transactions into done_q.
  task collect(int p);
    axl_axi_txn t;
    forever begin
      drv[p].done_mbx.get(t);
      done_q.push_back(t);
    end
  endtask

  function void submit(axl_axi_txn t);
    n_submitted++;
    drv[t.port].submit(t);
  endfunction

  // Transactions submitted and neither completed nor dropped by a reset.
  function int unsigned n_open();
    int unsigned n;
    n = 0;
    foreach (drv[p]) n += drv[p].n_submitted - drv[p].n_done - drv[p].n_dropped;
    return n;
  endfunction

  function int unsigned n_done();
    int unsigned n;
    n = 0;
    foreach (drv[p]) n += drv[p].n_done;
    return n;
  endfunction

  function int unsigned n_dropped();
    int unsigned n;
    n = 0;
    foreach (drv[p]) n += drv[p].n_dropped;
    return n;
  endfunction

  // Waits until every submitted transaction has completed (or was dropped by a reset) and the
  // scoreboard has checked every read; the watchdog of the test bounds the wait.
  task wait_quiet();
    while (n_open() != 0 || !sb.idle()) ctrl.wait_cycles(1);
  endtask

  // Waits until at most `n` transactions are open (to keep a submission stream flowing
  // without queueing the whole test at once).
  task wait_open_below(int unsigned n);
    while (n_open() > n) ctrl.wait_cycles(1);
  endtask

  function void set_dram_latency(int lat_min, int lat_max);
    foreach (dram[m]) begin
      dram[m].lat_min = lat_min;
      dram[m].lat_max = lat_max;
    end
  endfunction

  // Read error range on every DRAM model, mirrored in the reference model.
  function void add_read_err_range(bit [39:0] lo, bit [39:0] hi, axl_pkg::axl_resp_e resp);
    foreach (dram[m]) dram[m].add_err_range(lo, hi, resp, 1'b1, 1'b0);
    ref_mem.add_read_err_range(lo, hi, 2'(resp));
  endfunction

  // Protocol violations the DRAM models found in the cache's manager-port traffic.
  function int unsigned n_dram_errors();
    int unsigned n;
    n = 0;
    foreach (dram[m]) n += dram[m].n_errors;
    return n;
  endfunction

endclass
