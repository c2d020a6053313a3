// excl_spm: exclusive accesses to the scratchpad window reserve, pass and fail exactly as
// exclusive accesses to cacheable memory do (architecture, "Exclusive accesses": the AMBA AXI
// rule that an exclusive write passes only when no other write to its granule was ordered since
// the reservation; error table: a failed exclusive write answers OKAY and writes nothing).
//
// Half of the ways (at least one) go to the scratchpad; every scratchpad line used is written
// whole first (the window's content is defined only where written). Then, on every port:
// 1. Pass: an exclusive read of one word, of half a line and of a whole line answers EXOKAY on
//    every beat, and the exclusive write of the same address, size and length answers EXOKAY
//    and is performed (read back through the scoreboard).
// 2. Fail after a write: a one-byte write from another port (or another ID of this port)
//    completes between the exclusive read and write: the write answers OKAY and memory keeps
//    the other write's data (the scoreboard's model writes nothing for a failed exclusive).
// 3. Lone: an exclusive write of an ID without a reservation answers OKAY and writes nothing.
// 4. Retry loop: every port runs LDXR/STXR-style increments of one shared 8-byte counter in the
//    scratchpad (exclusive read, exclusive write of the value plus one, again on OKAY); every
//    increment must end within MaxTries attempts and the counter must end at the number of
//    increments.
// Every line used is read back at the end.
class axl_test_excl_spm extends axl_test_ras_base;

  localparam bit [39:0] SpmBase = 40'h70_0000_0000;
  localparam int Incs = 6;  // increments per port in the retry loop
  localparam int MaxTries = 64;  // attempts per increment before the loop counts as endless

  bit [33:0] used[$];
  int n_exokay;
  int n_incs;  // increments that passed in the retry loop

  function new(axl_env_cfg cfg);
    super.new("excl_spm", cfg);
    n_exokay = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 20;
    cfg.watchdog_cycles = 1_500_000;
  endfunction

  // Line k of port p in the scratchpad: slots, banks and sets spread.
  function bit [33:0] line(int p, int k);
    int unsigned nslot;
    nslot = (cfg.num_ways / 2 > 0) ? cfg.num_ways / 2 : 1;
    return spm_line(k % nslot, k % cfg.num_banks, (8 * p + k) % env.ref_mem.map.sets);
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
    if (t.bresp == axl_pkg::AXL_RESP_EXOKAY) n_exokay++;
  endfunction

  function void use_line(bit [33:0] l);
    foreach (used[i]) if (used[i] == l) return;
    used.push_back(l);
  endfunction

  // The 8 bytes at `a` (8-aligned) in the lanes of beat 0 of t.
  function bit [63:0] word_of(axl_axi_txn t, bit [39:0] a);
    return 64'(t.rdata[0] >> (8 * (a % 40'(cfg.port_bytes()))));
  endfunction

  task phase_pass(int p);
    axl_axi_txn r;
    axl_axi_txn w;
    int len[3];
    bit [2:0] size[3];
    len[0]  = 0;
    size[0] = 3'd3;
    len[1]  = int'(32 / cfg.port_bytes()) - 1;
    size[1] = cfg.port_size();
    len[2]  = int'(64 / cfg.port_bytes()) - 1;
    size[2] = cfg.port_size();
    for (int k = 0; k < 3; k++) begin
      r = excl_read(p, {line(p, k), 6'(k == 0 ? 8 : 0)}, len[k], size[k], 6'(k));
      do_txn(r);
      expect_rresp(r, axl_pkg::AXL_RESP_EXOKAY, "scratchpad exclusive read");
      w = excl_write(p, r.addr, len[k], size[k], 6'(k));
      do_txn(w);
      expect_bresp(w, axl_pkg::AXL_RESP_EXOKAY, "scratchpad exclusive write, no write between");
    end
  endtask

  task phase_fail(int p);
    axl_axi_txn r;
    axl_axi_txn x;
    axl_axi_txn w;
    int q;
    for (int k = 3; k < 5; k++) begin
      r = excl_read(p, {line(p, k), 6'd0}, 0, 3'd3, 6'(k));
      do_txn(r);
      expect_rresp(r, axl_pkg::AXL_RESP_EXOKAY, "scratchpad exclusive read");
      q = (k % 2 == 0) ? (p + 1) % int'(cfg.num_ports) : p;
      x = gen.make(AXL_TXN_WRITE, q, {line(p, k), 6'(16 + k)}, 0, 3'd0, axl_pkg::AXL_BURST_INCR,
                   6'(32 + k));
      do_txn(x);
      ctrl.wait_cycles(8);
      w = excl_write(p, r.addr, 0, 3'd3, r.id);
      do_txn(w);
      expect_bresp(w, axl_pkg::AXL_RESP_OKAY, "scratchpad exclusive write after a write");
      // The same line once more: the reservation was not renewed by the failed write.
      w = excl_write(p, r.addr, 0, 3'd3, r.id);
      do_txn(w);
      expect_bresp(w, axl_pkg::AXL_RESP_OKAY, "scratchpad exclusive write after a failed one");
    end
  endtask

  task phase_lone(int p);
    axl_axi_txn w;
    w = excl_write(p, {line(p, 5), 6'd24}, 0, 3'd3, 6'd30);
    do_txn(w);
    expect_bresp(w, axl_pkg::AXL_RESP_OKAY, "scratchpad exclusive write without a reservation");
    w = excl_write(p, {line(p, 5), 6'd0}, int'(64 / cfg.port_bytes()) - 1, cfg.port_size(), 6'd31);
    do_txn(w);
    expect_bresp(w, axl_pkg::AXL_RESP_OKAY, "scratchpad line exclusive write, no reservation");
  endtask

  // One port's increments of the counter at `a`.
  task incr_loop(int p, bit [39:0] a);
    axl_axi_txn r;
    axl_axi_txn w;
    bit [63:0] v;
    int tries;
    for (int i = 0; i < Incs; i++) begin
      tries = 0;
      forever begin
        tries++;
        if (tries > MaxTries) begin
          fail($sformatf(
               "port %0d: increment %0d of %h did not pass in %0d attempts", p, i, a, MaxTries));
          return;
        end
        r = excl_read(p, a, 0, 3'd3, 6'(40 + p));
        do_txn(r);
        if (r.rresp[0] != axl_pkg::AXL_RESP_EXOKAY) begin
          // No reservation was taken: the loop cannot end.
          fail($sformatf("port %0d: retry loop read %s answered %0d", p, r.sprint(), r.rresp[0]));
          return;
        end
        v = word_of(r, a) + 64'd1;
        w = excl_write(p, a, 0, 3'd3, 6'(40 + p));
        w.wdata[0] = 128'(v) << (8 * (a % 40'(cfg.port_bytes())));
        do_txn(w);
        if (w.bresp == axl_pkg::AXL_RESP_EXOKAY) break;
        ctrl.wait_cycles($urandom_range(6, 0));
      end
      n_incs++;
    end
  endtask

  task phase_loop();
    axl_axi_txn t;
    axl_axi_txn r;
    bit [39:0] a;
    a = {line(0, 6), 6'd16};
    use_line(line(0, 6));
    t = gen.make(AXL_TXN_WRITE, 0, a, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd39);
    t.wdata[0] = '0;
    do_txn(t);
    n_incs = 0;
    // The loops run in a process of their own, so that `wait fork` waits for them only (not
    // for the base's watchdog).
    fork
      begin
        for (int p = 0; p < int'(cfg.num_ports); p++) begin
          fork
            automatic int pp = p;
            incr_loop(pp, a);
          join_none
        end
        wait fork;
      end
    join
    r = gen.make(AXL_TXN_READ, 0, a, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd39);
    do_txn(r);
    note($sformatf("retry loop: %0d increments done, counter %0d", n_incs, word_of(r, a)));
    if (n_incs != Incs * int'(cfg.num_ports) || word_of(r, a) != 64'(n_incs)) begin
      fail($sformatf(
           "retry loop: %0d of %0d increments, counter reads %0d",
           n_incs,
           Incs * int'(cfg.num_ports),
           word_of(
               r, a
           )
           ));
    end
  endtask

  virtual task body();
    int unsigned n;
    apb_start();
    n = (cfg.num_ways / 2 > 0) ? cfg.num_ways / 2 : 1;
    spm_setup(n, SpmBase);
    note($sformatf("%0d ways given to the scratchpad at %h", n, SpmBase));
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int k = 0; k < 7; k++) use_line(line(p, k));
    end
    foreach (used[i]) write_bytes(i % int'(cfg.num_ports), used[i], 0, 64);
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      phase_pass(p);
      phase_fail(p);
      phase_lone(p);
    end
    phase_loop();
    foreach (used[i]) submit(gen.line_read(i % int'(cfg.num_ports), used[i], 6'(i % 8)));
    env.wait_quiet();
    note($sformatf("%0d exclusive writes passed", n_exokay));
  endtask

endclass
