// excl_plain_read: a plain (non-exclusive) read neither takes nor refreshes an exclusive
// reservation, in the front end's slots or in the bank's table (architecture, "Exclusive
// accesses": only an exclusive READ that commits sets an entry; AMBA AXI: an exclusive write
// passes only when no write to its granule was ordered since its exclusive read).
//
// On every port:
// 1. Refresh: eight IDs each take a reservation of their own line (EXOKAY); a one-byte write
//    from another port to each line clears them; then every one of the eight lines is read
//    plainly with every one of the eight IDs (so whatever slot a plain read carries, it meets
//    each reserved line); then each ID's exclusive write of its line must fail (OKAY, nothing
//    written).
// 2. No take, no clear: an ID holds a reservation of line L; a plain read of another line M
//    with that ID and a plain read of L with another ID follow; the exclusive write of L then
//    passes (EXOKAY) and the exclusive write of M by another ID that only read M plainly fails
//    (OKAY).
// 3. No take without a slot: an ID that never read exclusively reads L plainly; its exclusive
//    write of L fails (OKAY).
// Every line used is read back (scoreboard).
class axl_test_excl_plain_read extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0390_0000;

  function new(axl_env_cfg cfg);
    super.new("excl_plain_read", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 150;
    cfg.watchdog_cycles = 1_500_000;
  endfunction

  function bit [33:0] line(int p, int k);
    return Base + 34'(p * 64 + k);
  endfunction

  function void expect_rresp(axl_axi_txn t, axl_pkg::axl_resp_e exp, string what);
    foreach (t.rresp[i]) begin
      if (t.rresp[i] != exp) begin
        fail($sformatf(
             "%s: %s beat %0d RRESP %0d, expected %0d", what, t.sprint(), i, t.rresp[i], exp));
        return;
      end
    end
  endfunction

  function void expect_bresp(axl_axi_txn t, axl_pkg::axl_resp_e exp, string what);
    if (t.bresp != exp) begin
      fail($sformatf("%s: %s BRESP %0d, expected %0d", what, t.sprint(), t.bresp, exp));
    end
  endfunction

  task phase_refresh(int p);
    axl_axi_txn r[$];
    axl_axi_txn x;
    axl_axi_txn w;
    int q;
    q = (p + 1) % int'(cfg.num_ports);
    for (int k = 0; k < 8; k++) begin
      r.push_back(excl_read(p, {line(p, k), 6'd0}, 0, 3'd3, 6'(k)));
      do_txn(r[$]);
      expect_rresp(r[$], axl_pkg::AXL_RESP_EXOKAY, "exclusive read");
    end
    for (int k = 0; k < 8; k++) begin
      x = gen.make(AXL_TXN_WRITE, q, {line(p, k), 6'(40 + k)}, 0, 3'd0, axl_pkg::AXL_BURST_INCR,
                   6'(48 + k));
      do_txn(x);
    end
    ctrl.wait_cycles(8);
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 8; j++)
      do_txn(gen.make(AXL_TXN_READ, p, {line(p, j), 6'd0}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'(k)
             ));
    end
    // A whole-line plain read by another port as well.
    for (int k = 0; k < 8; k++) do_txn(gen.line_read(q, line(p, k), 6'(k)));
    for (int k = 0; k < 8; k++) begin
      w = excl_write(p, {line(p, k), 6'd0}, 0, 3'd3, 6'(k));
      do_txn(w);
      expect_bresp(w, axl_pkg::AXL_RESP_OKAY,
                   "exclusive write after a clearing write and plain reads of its line");
    end
  endtask

  task phase_no_take(int p);
    axl_axi_txn r;
    axl_axi_txn w;
    bit [33:0] l;
    bit [33:0] m;
    l = line(p, 16);
    m = line(p, 17);
    r = excl_read(p, {l, 6'd0}, 0, 3'd3, 6'd20);
    do_txn(r);
    expect_rresp(r, axl_pkg::AXL_RESP_EXOKAY, "exclusive read of L");
    do_txn(gen.make(AXL_TXN_READ, p, {m, 6'd0}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd20));
    do_txn(gen.make(AXL_TXN_READ, p, {l, 6'd0}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd21));
    do_txn(gen.make(AXL_TXN_READ, p, {m, 6'd0}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd21));
    w = excl_write(p, {m, 6'd0}, 0, 3'd3, 6'd21);
    do_txn(w);
    expect_bresp(w, axl_pkg::AXL_RESP_OKAY, "exclusive write of M after a plain read of M only");
    w = excl_write(p, {l, 6'd0}, 0, 3'd3, 6'd20);
    do_txn(w);
    expect_bresp(w, axl_pkg::AXL_RESP_EXOKAY,
                 "exclusive write of L after plain reads of L and of another line");
  endtask

  task phase_no_slot(int p);
    axl_axi_txn w;
    bit [33:0] l;
    l = line(p, 18);
    do_txn(gen.line_read(p, l, 6'd25));
    do_txn(gen.make(AXL_TXN_READ, p, {l, 6'd8}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd25));
    w = excl_write(p, {l, 6'd8}, 0, 3'd3, 6'd25);
    do_txn(w);
    expect_bresp(w, axl_pkg::AXL_RESP_OKAY, "exclusive write after plain reads only");
  endtask

  virtual task body();
    apb_start();
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      phase_refresh(p);
      phase_no_take(p);
      phase_no_slot(p);
    end
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int k = 0; k < 19; k++) submit(gen.line_read(p, line(p, k), 6'(k % 16)));
    end
    env.wait_quiet();
  endtask

endclass
