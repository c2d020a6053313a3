// wlast_chk: writes whose WLAST disagrees with AWLEN, sent on purpose. The front end counts the
// beats of a write from AWLEN and answers a burst whose WLAST disagrees SLVERR, writing nothing
// of it (front-end document, WLAST check); AMBA AXI makes such a burst a protocol error of the
// requester ("AMBA AXI and ACE Protocol Specification", A3.4.1). The test announces the bursts
// to the protocol checkers (chk_wlast_mismatch_ok) and checks that the checker of each port
// counted every disagreement: two per burst of two or more beats (WLAST one beat early, none on
// the last beat), one per single-beat burst (no WLAST). W waits for its AW handshake here, so
// that every beat is checked against a known AWLEN. The scoreboard is told the faulty IDs
// (SLVERR expected, nothing written); the lines are then read back and checked against the
// model, and a plain write and read after the phase, with the checker strict again, must pass.
// Assertion control is scoped to the one rule the test breaks on purpose: the protocol
// checker's WLAST rule, through chk_wlast_mismatch_ok (it counts instead of failing). Every
// other assertion of the design and of the checkers stays on while the bad bursts are on the
// bus; the test makes no $assertoff (which in this simulator would switch off every assertion,
// immediate ones included, of every module).
class axl_test_wlast_chk extends axl_test_base;

  localparam int NumPerPort = 12;

  function new(axl_env_cfg cfg);
    super.new("wlast_chk", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 2 * NumPerPort;
    cfg.watchdog_cycles = 200_000;
  endfunction

  virtual function void configure_env();
    foreach (env.drv[p]) env.drv[p].w_with_aw = 1'b0;
  endfunction

  virtual task body();
    axl_axi_txn t;
    bit [33:0] base;
    bit [33:0] l;
    int expect_n[4];
    int len;
    base = 34'h0300_0000;  // byte address 0xc0_0000_0000
    ctrl.chk_wlast_mismatch_ok = 1'b1;
    // Each of these bursts is answered SLVERR and writes nothing (front-end document, WLAST
    // check): the scoreboard is told their IDs.
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int i = 0; i < NumPerPort; i++) env.sb.wlast_fault_id[p][i] = 1'b1;
    end
    ctrl.wait_cycles(2);
    for (int i = 0; i < NumPerPort; i++) begin
      for (int p = 0; p < int'(cfg.num_ports); p++) begin
        l = base + 34'(64 * p + i);
        len = (i % 3 == 0) ? 0 : int'(cfg.port_line_beats()) - 1;
        t = gen.make(AXL_TXN_WRITE, p, {l, 6'd0}, len, cfg.port_size(), axl_pkg::AXL_BURST_INCR,
                     6'(i));
        t.wlast_wrong = 1'b1;
        expect_n[p] += (len == 0) ? 1 : 2;
        submit(t);
      end
    end
    env.wait_quiet();
    ctrl.wait_cycles(4);
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int i = 0; i < NumPerPort; i++) env.sb.wlast_fault_id[p][i] = 1'b0;
    end
    ctrl.chk_wlast_mismatch_ok = 1'b0;
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      if (ctrl.chk_wlast_mismatches[p] != expect_n[p]) begin
        fail($sformatf(
             "port %0d: the protocol checker counted %0d WLAST mismatches, %0d sent",
             p,
             ctrl.chk_wlast_mismatches[p],
             expect_n[p]
             ));
      end
    end
    // Nothing of the faulty writes reached the cache (the scoreboard checks the reads against
    // the model), then ordinary traffic, checker strict again.
    for (int i = 0; i < NumPerPort; i++) begin
      for (int p = 0; p < int'(cfg.num_ports); p++) begin
        submit(gen.line_read((p + 1) % int'(cfg.num_ports), base + 34'(64 * p + i), 6'(i)));
      end
    end
    env.wait_quiet();
    do_txn(gen.line_write(0, base + 34'(1000), 6'd1));
    do_txn(gen.line_read(0, base + 34'(1000), 6'd2));
  endtask

endclass
