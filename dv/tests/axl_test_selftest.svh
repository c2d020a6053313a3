// selftest: checks the checker. The reference model's burst arithmetic, address map and atomic
// operations against values worked out by hand from the AMBA AXI rules and the specification, and a
// second scoreboard fed with made-up monitor records, so that every rule of the scoreboard is seen
// to accept what it must and to flag what it must: a stale value, a value no order allows, an
// overlap (old and new accepted), a deferred check, a wrong response code, a wrong beat count, two
// bursts of one ID in the wrong order, a response without a request, two writes that overlapped
// each other; every byte lane of every beat of a line read corrupted in turn, every wrong response
// code on every beat of a read expected OKAY, DECERR (outside the scratchpad) and SLVERR (a
// poisoned word), a burst one beat short or long on the bus, every wrong BRESP of a plain and of a
// DECERR write, every wrong response of an atomic; an atomic's old value, its result seen by a
// later read, a wrong old value, an AtomicStore (alone, and among overlapping writes, where its
// result is bounded byte by byte), a refused atomic answered OKAY; an AtomicLoad, two writes and
// two AtomicSwaps of two bytes, all overlapping in time, whose returned values the order of their
// AW handshakes gives and not that of their completions (accepted whichever swap's record is taken
// first or completes first, with the bytes' earlier value held as a write or settled), and among
// them a lost update, an old value never written and two stale reads after them; two overlapping
// AtomicLoad ADDs that both return the value before them beside a swap whose data is that value
// (legal: one ADD read the swap's data) or another value (a lost update); an exclusive read and
// write that must pass, a second exclusive write on a used reservation, an exclusive read
// answered OKAY. The design is idle for all of these. Last, the storage error injector of the
// testbench: a double-bit error flipped into word 0 of a written line must make its read answer
// SLVERR on the beat that overlaps word 0 and OKAY on the others. And the APB driver: an access
// started in the cycle of init() keeps its PSEL (the APB checker would flag it), reading the ID
// register's value of the specification.
class axl_test_selftest extends axl_test_base;

  axl_ref_mem m2;
  axl_scoreboard sb2;
  mailbox #(axl_axi_txn) st_mbx[4];
  mailbox #(axl_axi_txn) dn_mbx[4];
  bit [39:0] base;

  function new(axl_env_cfg cfg);
    super.new("selftest", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 0;
    cfg.watchdog_cycles = 20_000;
  endfunction

  function void expect_eq(string what, longint got, longint exp);
    if (got != exp) fail($sformatf("%s: got %h, expected %h", what, got, exp));
  endfunction

  virtual task body();
    model_checks();
    scoreboard_checks();
    atomic_excl_checks();
    atomic_order_checks();
    injector_check();
    apb_check();
  endtask

  // ------------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------------
  // The hand-worked values are compared at 64 bits whatever the width of the function.
  /* verilator lint_off WIDTHEXPAND */
  function void model_checks();
    axl_ref_map map;
    // WRAP of four 8-byte beats from 0x38 wraps at the 32-byte container 0x20..0x3f.
    expect_eq("wrap beat 1", axl_ref_axi::beat_addr(40'h38, 8'd3, 3'd3, 2'b10, 1), 40'h20);
    expect_eq("wrap beat 3", axl_ref_axi::beat_addr(40'h38, 8'd3, 3'd3, 2'b10, 3), 40'h30);
    // Unaligned INCR of 4-byte beats from 0x13: 0x13, then aligned 0x14, 0x18.
    expect_eq("incr beat 1", axl_ref_axi::beat_addr(40'h13, 8'd2, 3'd2, 2'b01, 1), 40'h14);
    expect_eq("incr beat 2", axl_ref_axi::beat_addr(40'h13, 8'd2, 3'd2, 2'b01, 2), 40'h18);
    expect_eq("lanes beat 0", axl_ref_axi::beat_lanes(40'h13, 8'd2, 3'd2, 2'b01, 0, 8), 16'h0008);
    expect_eq("lanes beat 1", axl_ref_axi::beat_lanes(40'h13, 8'd2, 3'd2, 2'b01, 1, 8), 16'h00f0);
    expect_eq("lanes narrow", axl_ref_axi::beat_lanes(40'h13, 8'd2, 3'd2, 2'b01, 2, 16), 16'h0f00);
    expect_eq("legal incr", axl_ref_axi::burst_legal(40'hfc0, 8'd3, 3'd4, 2'b01, 16), 1);
    expect_eq("4k crossing", axl_ref_axi::burst_legal(40'hfc0, 8'd4, 3'd4, 2'b01, 16), 0);
    expect_eq("wrap of 3", axl_ref_axi::burst_legal(40'h0, 8'd2, 3'd3, 2'b10, 16), 0);
    expect_eq("wrap unaligned", axl_ref_axi::burst_legal(40'h4, 8'd3, 3'd3, 2'b10, 16), 0);
    expect_eq("fixed", axl_ref_axi::burst_legal(40'h0, 8'd0, 3'd3, 2'b00, 16), 0);
    expect_eq("size over bus", axl_ref_axi::burst_legal(40'h0, 8'd0, 3'd4, 2'b01, 8), 0);
    // AMBA atomics on one and two bytes.
    expect_eq("add", axl_ref_amo::apply(6'h20, 1, 64'hff, 64'h02, 0), 64'h01);
    expect_eq("smax", axl_ref_amo::apply(6'h24, 1, 64'h80, 64'h01, 0), 64'h01);
    expect_eq("umax", axl_ref_amo::apply(6'h26, 1, 64'h80, 64'h01, 0), 64'h80);
    expect_eq("smin", axl_ref_amo::apply(6'h25, 2, 64'hfffe, 64'h0003, 0), 64'hfffe);
    expect_eq("clr", axl_ref_amo::apply(6'h11, 1, 64'hf0, 64'h30, 0), 64'hc0);
    expect_eq("set", axl_ref_amo::apply(6'h13, 1, 64'h0f, 64'h30, 0), 64'h3f);
    expect_eq("eor", axl_ref_amo::apply(6'h12, 1, 64'hff, 64'h0f, 0), 64'hf0);
    expect_eq("swap", axl_ref_amo::apply(6'h30, 2, 64'h1234, 64'hbeef, 0), 64'hbeef);
    expect_eq("compare equal", axl_ref_amo::apply(6'h31, 2, 64'h1234, 64'hbeef, 64'h1234),
              64'hbeef);
    expect_eq("compare unequal", axl_ref_amo::apply(6'h31, 2, 64'h1234, 64'hbeef, 64'h1235),
              64'h1234);
    // Big-endian add of two bytes: memory bytes 01 ff hold 0x01ff; adding 1 gives 02 00.
    expect_eq("add big-endian", axl_ref_amo::apply(6'h28, 2, 64'hff01, 64'h0100, 0), 64'h0002);
    // Bank hash with the reset masks on four banks: line 4 has line[b+31:b] = 1, which flips
    // bank bit 0 (mask 0x5555_5555) and not bank bit 1 (mask 0xaaaa_aaaa).
    map = new(4, 16, 1024 * 1024);
    expect_eq("bank of line 1", map.bank_of(34'd1), 1);
    expect_eq("bank of line 4", map.bank_of(34'd4), 1);
    expect_eq("bank of line 8", map.bank_of(34'd8), 2);
    expect_eq("set of line 0x3fc", map.set_of(34'h3fc), 8'hff);
    expect_eq("scratchpad window", map.spm_decerr(40'hff_fff0_0040), 1);
    expect_eq("below the window", map.spm_decerr(40'hff_ffef_ffc0), 0);
  endfunction
  /* verilator lint_on WIDTHEXPAND */

  // ------------------------------------------------------------------------------------------
  // Scoreboard with made-up monitor records
  // ------------------------------------------------------------------------------------------
  // Waits for the next rising edge and a little after it, so that the record is seen by the
  // scoreboard's poll at the following falling edge, stamped with that rising edge.
  task edge_();
    @(posedge ctrl.clk);
    #100ps;
  endtask

  function axl_axi_txn mk(axl_txn_kind_e kind, bit [5:0] id, bit [39:0] addr, int beats = 1,
                          axl_pkg::axl_burst_e burst = axl_pkg::AXL_BURST_INCR);
    axl_axi_txn t;
    t = gen.make(kind, 0, addr, beats - 1, cfg.port_size(), burst, id);
    return t;
  endfunction

  // Write of one byte `v` at base (the rest of the beat not strobed).
  function axl_axi_txn mk_wr(bit [5:0] id, bit [7:0] v);
    axl_axi_txn t;
    t = gen.make(AXL_TXN_WRITE, 0, base, 0, cfg.port_size(), axl_pkg::AXL_BURST_INCR, id);
    t.wstrb[0] = 16'h0001;
    t.wdata[0][7:0] = v;
    t.bresp = axl_pkg::AXL_RESP_OKAY;
    return t;
  endfunction

  // Read of the beat at `a` answered with the settled content, byte 0 replaced by `v0`.
  function void fill_read(axl_axi_txn t, bit [7:0] v0, bit use_v0 = 1'b1,
                          axl_pkg::axl_resp_e resp = axl_pkg::AXL_RESP_OKAY, int beats = -1);
    int n;
    n = (beats < 0) ? int'(t.len) + 1 : beats;
    t.rdata = new[n];
    t.rresp = new[n];
    for (int i = 0; i < n; i++) begin
      t.rdata[i] = '0;
      for (int unsigned l = 0; l < cfg.port_bytes(); l++) begin
        t.rdata[i][8*l+:8] = m2.get_byte(
            axl_ref_axi::lane_addr(t.addr, t.len, t.size, t.burst, i, l, cfg.port_bytes()));
      end
      t.rresp[i] = resp;
    end
    t.r_count = n;
    if (use_v0) t.rdata[0][7:0] = v0;
  endfunction

  // Queues the record of an address handshake (start_) or of a completion (done_) of port `p`.
  task start_(axl_axi_txn t, int p = 0);
    void'(st_mbx[p].try_put(t));
  endtask

  task done_(axl_axi_txn t, int p = 0);
    void'(dn_mbx[p].try_put(t));
  endtask

  // Runs `n` cycles and checks whether the scoreboard flagged anything since `e0`.
  task expect_flag(string what, int unsigned e0, bit flagged);
    ctrl.wait_cycles(3);
    if ((sb2.n_errors > e0) != flagged) begin
      fail($sformatf("scoreboard rule '%s': %s", what, flagged ? "not flagged" : "flagged"));
    end
  endtask

  task scoreboard_checks();
    axl_axi_txn w;
    axl_axi_txn w2;
    axl_axi_txn r;
    axl_axi_txn r2;
    bit [7:0] init;
    int unsigned e0;
    int unsigned checked;
    m2  = new(cfg.num_ports, cfg.num_banks, cfg.num_ways, cfg.cache_bytes);
    sb2 = new(cfg, m2);
    foreach (st_mbx[p]) begin
      st_mbx[p] = new();
      dn_mbx[p] = new();
      sb2.start_mbx[p] = st_mbx[p];
      sb2.done_mbx[p] = dn_mbx[p];
    end
    fork
      sb2.run();
    join_none
    base = 40'h70_0000_0000;
    init = m2.get_byte(base);
    $display("%s: the scoreboard below reports made-up mismatches on purpose", name);
    // A read after a write's B sees the write; the initial value is stale.
    edge_();
    w = mk_wr(1, init ^ 8'h5a);
    start_(w);
    repeat (3) edge_();
    done_(w);
    repeat (2) edge_();
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 2, base);
    start_(r);
    edge_();
    fill_read(r, init ^ 8'h5a);
    done_(r);
    expect_flag("value of a completed write", e0, 1'b0);
    e0 = sb2.n_errors;
    edge_();
    r = mk(AXL_TXN_READ, 2, base);
    start_(r);
    edge_();
    fill_read(r, init);
    done_(r);
    expect_flag("stale value", e0, 1'b1);
    // Overlap: a read between a write's AW and B may return the old or the new value; its
    // check waits for the B.
    for (int k = 0; k < 3; k++) begin
      e0 = sb2.n_errors;
      checked = sb2.n_reads_checked;
      edge_();
      w = mk_wr(3, 8'(init ^ 8'h5a ^ 8'(k + 1)));
      start_(w);
      edge_();
      r = mk(AXL_TXN_READ, 4, base);
      start_(r);
      edge_();
      case (k)
        0: fill_read(r, init ^ 8'h5a);  // old value
        1: fill_read(r, 8'(init ^ 8'h5a ^ 8'(k + 1)));  // new value
        default: fill_read(r, 8'(init ^ 8'ha5));  // neither
      endcase
      done_(r);
      repeat (3) edge_();
      if (sb2.n_reads_checked != checked) fail("scoreboard rule 'deferred check': not deferred");
      done_(w);
      expect_flag($sformatf("overlap case %0d", k), e0, k == 2);
      if (sb2.n_reads_checked != checked + 1) fail("scoreboard rule 'deferred check': not run");
    end
    // A legal read answered SLVERR, an illegal one answered OKAY, a short burst.
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 5, base + 40'h40);
    start_(r);
    edge_();
    fill_read(r, 0, 1'b0, axl_pkg::AXL_RESP_SLVERR);
    done_(r);
    expect_flag("wrong response code", e0, 1'b1);
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 5, base + 40'h40, 1, axl_pkg::AXL_BURST_FIXED);
    start_(r);
    edge_();
    fill_read(r, 0, 1'b0);
    done_(r);
    expect_flag("illegal burst answered OKAY", e0, 1'b1);
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 5, base + 40'h40, 2);
    start_(r);
    edge_();
    fill_read(r, 0, 1'b0, axl_pkg::AXL_RESP_OKAY, 1);
    done_(r);
    expect_flag("beat count", e0, 1'b1);
    // Two reads of one ID: the first R burst carries the second one's data.
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 6, base + 40'h80);
    r2 = mk(AXL_TXN_READ, 6, base + 40'hc0);
    start_(r);
    start_(r2);
    edge_();
    fill_read(r2, 0, 1'b0);
    r.rdata = r2.rdata;
    r.rresp = r2.rresp;
    fill_read(r2, 0, 1'b0);
    done_(r);
    edge_();
    done_(r2);
    expect_flag("same-ID order", e0, 1'b1);
    // A response without a request.
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 7, base);
    fill_read(r, 0, 1'b0);
    edge_();
    done_(r);
    expect_flag("response without request", e0, 1'b1);
    // Two writes that overlapped each other, both completed before the read: either value is
    // legal; a third write that starts after both completed hides both.
    edge_();
    w = mk_wr(8, 8'h11);
    start_(w);
    repeat (2) edge_();
    w2 = mk_wr(9, 8'h22);
    start_(w2);
    repeat (2) edge_();
    done_(w2);
    repeat (2) edge_();
    done_(w);
    edge_();
    // Once a read returned 0x11, 0x11 is the later of the two in coherence order: a later
    // read may not return 0x22.
    for (int k = 0; k < 4; k++) begin
      e0 = sb2.n_errors;
      r  = mk(AXL_TXN_READ, 10, base);
      start_(r);
      edge_();
      fill_read(r, (k < 2) ? 8'h11 : (k == 2) ? 8'h22 : 8'h33);
      done_(r);
      expect_flag($sformatf("overlapping writes case %0d", k), e0, k >= 2);
    end
    w = mk_wr(11, 8'h33);
    start_(w);
    edge_();
    done_(w);
    edge_();
    e0 = sb2.n_errors;
    r  = mk(AXL_TXN_READ, 12, base);
    start_(r);
    edge_();
    fill_read(r, 8'h11);
    done_(r);
    expect_flag("write hidden by a later write", e0, 1'b1);
    sb2.report();
    if (!sb2.idle()) fail("second scoreboard not idle");
  endtask

  // ------------------------------------------------------------------------------------------
  // Atomics and exclusives in the second scoreboard
  // ------------------------------------------------------------------------------------------
  // An atomic of 2^size bytes (8 unless told) at `a` with operand `opnd` (and compare value
  // `cmp`) whose R beat returns `old` and whose B is `bresp`.
  function axl_axi_txn mk_amo(
      bit [5:0] id, bit [5:0] atop, bit [39:0] a, bit [63:0] opnd, bit [63:0] cmp, bit [63:0] old,
      axl_pkg::axl_resp_e bresp = axl_pkg::AXL_RESP_OKAY, bit [2:0] size = 3'd3);
    axl_axi_txn t;
    logic [127:0] wd;
    logic [15:0] ws;
    int unsigned n;
    int unsigned lane;
    t = gen.make(AXL_TXN_ATOMIC, 0, a, 0, size, axl_pkg::AXL_BURST_INCR, id);
    t.atop = atop;
    axl_ref_amo::place(atop, a, size, opnd, cmp, cfg.port_bytes(), wd, ws);
    t.wdata[0] = wd;
    t.wstrb[0] = ws;
    t.bresp = bresp;
    n = axl_ref_amo::operand_bytes(atop, size);
    t.rdata = new[t.r_beats()];
    t.rresp = new[t.r_beats()];
    if (t.r_beats() > 0) begin
      t.rdata[0] = '0;
      for (int unsigned i = 0; i < n; i++) begin
        lane = int'((a + 40'(i)) % 40'(cfg.port_bytes()));
        t.rdata[0][8*lane+:8] = old[8*i+:8];
      end
      t.rresp[0] = bresp;
    end
    t.r_count = t.r_beats();
    return t;
  endfunction

  // An 8-byte read (exclusive with `lock`) at `a` answered `resp` with the bytes of `v`.
  function axl_axi_txn mk_rd8(bit [5:0] id, bit [39:0] a, bit [63:0] v, bit lock,
                              axl_pkg::axl_resp_e resp = axl_pkg::AXL_RESP_OKAY);
    axl_axi_txn  t;
    int unsigned lane;
    t = gen.make(AXL_TXN_READ, 0, a, 0, 3'd3, axl_pkg::AXL_BURST_INCR, id);
    t.lock = lock;
    t.rdata = new[1];
    t.rresp = new[1];
    t.rdata[0] = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      lane = int'((a + 40'(i)) % 40'(cfg.port_bytes()));
      t.rdata[0][8*lane+:8] = v[8*i+:8];
    end
    t.rresp[0] = resp;
    t.r_count  = 1;
    return t;
  endfunction

  // An 8-byte write (exclusive with `lock`) of `v` at `a` answered `bresp`.
  function axl_axi_txn mk_wr8(bit [5:0] id, bit [39:0] a, bit [63:0] v, bit lock,
                              axl_pkg::axl_resp_e bresp);
    axl_axi_txn  t;
    int unsigned lane;
    t = gen.make(AXL_TXN_WRITE, 0, a, 0, 3'd3, axl_pkg::AXL_BURST_INCR, id);
    t.lock = lock;
    t.wdata[0] = '0;
    t.wstrb[0] = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      lane = int'((a + 40'(i)) % 40'(cfg.port_bytes()));
      t.wdata[0][8*lane+:8] = v[8*i+:8];
      t.wstrb[0][lane] = 1'b1;
    end
    t.bresp = bresp;
    return t;
  endfunction

  // Starts `t`, completes it after two edges and checks the verdict.
  task one_op(string what, axl_axi_txn t, bit flagged);
    int unsigned e0;
    e0 = sb2.n_errors;
    edge_();
    start_(t);
    repeat (2) edge_();
    done_(t);
    expect_flag(what, e0, flagged);
  endtask

  task atomic_excl_checks();
    bit [39:0] a;
    bit [63:0] old;
    bit [63:0] opnd;
    bit [5:0] load_add;
    bit [5:0] store_set;
    int unsigned e0;
    a = base + 40'h100;
    load_add = {2'b10, 1'b0, 3'(axl_ref_amo::AMO_ADD)};
    store_set = {2'b01, 1'b0, 3'(axl_ref_amo::AMO_SET)};
    old = m2.get_value(a, 8);
    opnd = 64'h0123_4567_89ab_cdef;
    // AtomicLoad ADD returning the settled value; a later read sees the sum, not the old value.
    one_op("atomic old value", mk_amo(20, load_add, a, opnd, 0, old), 1'b0);
    one_op("read after an atomic", mk_rd8(21, a, old + opnd, 1'b0), 1'b0);
    one_op("stale value after an atomic", mk_rd8(21, a, old, 1'b0), 1'b1);
    // AtomicStore SET: the read after it sees old | operand.
    old  = old + opnd;
    opnd = 64'h8000_0000_0000_0001;
    one_op("AtomicStore", mk_amo(22, store_set, a, opnd, 0, 0), 1'b0);
    one_op("read after an AtomicStore", mk_rd8(21, a, old | opnd, 1'b0), 1'b0);
    // Two overlapping AtomicLoad-ADDs that both return the same old value: a lost update.
    begin
      axl_axi_txn t1;
      axl_axi_txn t2;
      old = m2.get_value(a + 40'h18, 8);
      t1  = mk_amo(28, load_add, a + 40'h18, 1, 0, old);
      t2  = mk_amo(29, load_add, a + 40'h18, 2, 0, old);
      e0  = sb2.n_errors;
      edge_();
      start_(t1);
      start_(t2);
      repeat (2) edge_();
      done_(t1);
      done_(t2);
      repeat (2) edge_();
      expect_flag("two atomics returning one old value", e0, 1'b1);
    end
    // A wrong old value; then a refused atomic (AWLOCK set) answered OKAY.
    old = m2.get_value(a + 40'h8, 8);
    one_op("wrong atomic old value", mk_amo(23, load_add, a + 40'h8, 1, 0, old ^ 64'h10), 1'b1);
    begin
      axl_axi_txn t;
      t = mk_amo(24, load_add, a + 40'h10, 1, 0, m2.get_value(a + 40'h10, 8));
      t.lock = 1'b1;
      one_op("refused atomic answered OKAY", t, 1'b1);
    end
    // Exclusive pair that must pass, a second exclusive write on the used reservation, an
    // exclusive read answered OKAY.
    a   = base + 40'h200;
    old = m2.get_value(a, 8);
    one_op("exclusive read", mk_rd8(25, a, old, 1'b1, axl_pkg::AXL_RESP_EXOKAY), 1'b0);
    one_op("exclusive write that must pass", mk_wr8(
           25, a, 64'h5555_aaaa_5555_aaaa, 1'b1, axl_pkg::AXL_RESP_EXOKAY), 1'b0);
    one_op("read after an exclusive write", mk_rd8(26, a, 64'h5555_aaaa_5555_aaaa, 1'b0), 1'b0);
    one_op("failed exclusive write on a used reservation", mk_wr8(
           25, a, 64'h1, 1'b1, axl_pkg::AXL_RESP_OKAY), 1'b0);
    one_op("read after a failed exclusive write", mk_rd8(26, a, 64'h5555_aaaa_5555_aaaa, 1'b0),
           1'b0);
    one_op("exclusive write passing on a used reservation", mk_wr8(
           25, a, 64'h1, 1'b1, axl_pkg::AXL_RESP_EXOKAY), 1'b1);
    one_op("exclusive read answered OKAY", mk_rd8(27, a, 64'h5555_aaaa_5555_aaaa, 1'b1), 1'b1);
    store_bounds_check();
    corruption_checks();
    sb2.report();
    if (!sb2.idle()) fail("second scoreboard not idle after the atomics and exclusives");
  endtask

  // An AtomicStore SET of 0x01 in every byte overlapped by five plain writes of even, non-zero
  // bytes: each of its bytes has six legal old values, too many joint combinations to
  // enumerate, so its result is bounded byte by byte. A later read may return a write's value
  // or a write's value with bit 0 set; 0x00 in a byte is neither.
  task store_bounds_check();
    axl_axi_txn w[5];
    axl_axi_txn st;
    bit [39:0] a;
    bit [63:0] v;
    int unsigned e0;
    int unsigned nb0;
    bit [5:0] store_set;
    a = base + 40'h300;
    store_set = {2'b01, 1'b0, 3'(axl_ref_amo::AMO_SET)};
    nb0 = sb2.n_store_bytewise;
    e0 = sb2.n_errors;
    foreach (w[k]) begin
      edge_();
      w[k] = mk_wr8(6'(30 + k), a, {8{8'(2 * k + 2)}}, 1'b0, axl_pkg::AXL_RESP_OKAY);
      start_(w[k]);
    end
    edge_();
    st = mk_amo(36, store_set, a, {8{8'h01}}, 0, 0);
    start_(st);
    repeat (2) edge_();
    done_(st);
    foreach (w[k]) begin
      edge_();
      done_(w[k]);
    end
    expect_flag("AtomicStore among overlapping writes", e0, 1'b0);
    expect_eq("AtomicStore results bounded byte by byte", longint'(sb2.n_store_bytewise),
              longint'(nb0) + 1);
    v = {8'h03, 8'h04, 8'h05, 8'h06, 8'h07, 8'h08, 8'h09, 8'h0a};
    one_op("byte-bounded AtomicStore: legal bytes", mk_rd8(37, a, v, 1'b0), 1'b0);
    one_op("byte-bounded AtomicStore: a zero byte", mk_rd8(37, a, v & ~64'hff, 1'b0), 1'b1);
  endtask

  // Every beat position, byte lane and response code: a line read of settled bytes answered
  // correctly, then with one byte of one lane of one beat changed (a different bit for each
  // position), one beat answered with each wrong code, one beat short or long on the bus; a read
  // of the scratchpad window (DECERR, no scratchpad ways) and one overlapping a poisoned word
  // (SLVERR on the beat of that word) answered with each wrong code on that beat; every wrong
  // BRESP of a plain write and of a write to the window; an atomic answered with each wrong B
  // and with a wrong code on its R beat alone. Each corruption must be flagged.
  task corruption_checks();
    axl_axi_txn r;
    axl_axi_txn w;
    bit [39:0] a;
    bit [39:0] win;
    bit [39:0] pa;
    int beats;
    int bus;
    int n0;
    axl_pkg::axl_resp_e codes[4];
    codes = '{
        axl_pkg::AXL_RESP_OKAY,
        axl_pkg::AXL_RESP_EXOKAY,
        axl_pkg::AXL_RESP_SLVERR,
        axl_pkg::AXL_RESP_DECERR
    };
    beats = int'(cfg.port_line_beats());
    bus = int'(cfg.port_bytes());
    a = base + 40'h400;
    n0 = fail_msgs.size();
    r = mk(AXL_TXN_READ, 40, a, beats);
    fill_read(r, 0, 1'b0);
    one_op("line read answered correctly", r, 1'b0);
    for (int i = 0; i < beats; i++) begin
      for (int l = 0; l < bus; l++) begin
        r = mk(AXL_TXN_READ, 40, a, beats);
        fill_read(r, 0, 1'b0);
        r.rdata[i][8*l+:8] ^= 8'(1 << ((i + l) % 8));
        one_op($sformatf("beat %0d lane %0d corrupted", i, l), r, 1'b1);
      end
      foreach (codes[c]) begin
        if (codes[c] == axl_pkg::AXL_RESP_OKAY) continue;
        r = mk(AXL_TXN_READ, 41, a, beats);
        fill_read(r, 0, 1'b0);
        r.rresp[i] = codes[c];
        one_op($sformatf("beat %0d answered %0d, expected OKAY", i, codes[c]), r, 1'b1);
      end
    end
    r = mk(AXL_TXN_READ, 42, a, beats);
    fill_read(r, 0, 1'b0);
    r.r_count = beats - 1;
    one_op("last R beat missing on the bus", r, 1'b1);
    r = mk(AXL_TXN_READ, 42, a, beats);
    fill_read(r, 0, 1'b0);
    r.r_count = beats + 1;
    one_op("one R beat too many on the bus", r, 1'b1);
    // Outside the scratchpad: every beat DECERR, its data not checked (the window at its reset
    // place, the top cache_bytes of the address space, with no scratchpad way).
    win = m2.map.spm_base + 40'h40;
    if (!m2.map.spm_decerr(win)) fail($sformatf("%h is not in the scratchpad window", win));
    for (int i = 0; i < beats; i++) begin
      foreach (codes[c]) begin
        r = mk(AXL_TXN_READ, 43, win, beats);
        fill_read(r, 0, 1'b0, axl_pkg::AXL_RESP_DECERR);
        r.rresp[i] = codes[c];
        one_op($sformatf("window read: beat %0d answered %0d, expected DECERR", i, codes[c]), r,
               codes[c] != axl_pkg::AXL_RESP_DECERR);
      end
    end
    // A poisoned word in beat i of its own line: SLVERR on that beat, OKAY on the others.
    for (int i = 0; i < beats; i++) begin
      pa = a + 40'h40 * 40'(i + 1);
      m2.poison_word(pa + 40'(i * bus), sb2.now - 1);
      foreach (codes[c]) begin
        r = mk(AXL_TXN_READ, 44, pa, beats);
        fill_read(r, 0, 1'b0);
        r.rresp[i] = codes[c];
        one_op($sformatf("poisoned word in beat %0d answered %0d, expected SLVERR", i, codes[c]), r,
               codes[c] != axl_pkg::AXL_RESP_SLVERR);
      end
    end
    // Write responses: each on a line of its own (a write answered wrongly is still recorded).
    foreach (codes[c]) begin
      w = gen.make(
          AXL_TXN_WRITE,
          0,
          a + 40'h1000 + 40'h40 * 40'(c),
          0,
          cfg.port_size(),
          axl_pkg::AXL_BURST_INCR,
          6'd45
      );
      w.bresp = codes[c];
      one_op($sformatf("plain write answered %0d, expected OKAY", codes[c]), w,
             codes[c] != axl_pkg::AXL_RESP_OKAY);
      w = gen.make(
          AXL_TXN_WRITE,
          0,
          win + 40'h40 * 40'(c),
          0,
          cfg.port_size(),
          axl_pkg::AXL_BURST_INCR,
          6'd46
      );
      w.bresp = codes[c];
      one_op($sformatf("window write answered %0d, expected DECERR", codes[c]), w,
             codes[c] != axl_pkg::AXL_RESP_DECERR);
    end
    // Atomics: AtomicLoad ADD of a settled word, answered with each code on B and R; then OKAY on
    // B and each wrong code on its R beat alone.
    foreach (codes[c]) begin
      bit [39:0] aa;
      aa = a + 40'h2000 + 40'h40 * 40'(c);
      if (codes[c] == axl_pkg::AXL_RESP_OKAY) continue;
      r = mk_amo(47, {2'b10, 1'b0, 3'(axl_ref_amo::AMO_ADD)}, aa, 1, 0, m2.get_value(aa, 8),
                 codes[c]);
      one_op($sformatf("atomic answered %0d, expected OKAY", codes[c]), r, 1'b1);
      aa = aa + 40'h1000;
      r = mk_amo(48, {2'b10, 1'b0, 3'(axl_ref_amo::AMO_ADD)}, aa, 1, 0, m2.get_value(aa, 8));
      r.rresp[0] = codes[c];
      one_op($sformatf("atomic R beat answered %0d, B OKAY", codes[c]), r, 1'b1);
    end
    $display("%s: corruption checks: %0d cases failed", name, fail_msgs.size() - n0);
  endtask

  // ------------------------------------------------------------------------------------------
  // Overlapping atomics and writes of two bytes in the second scoreboard
  // ------------------------------------------------------------------------------------------
  // A write burst of `beats` beats of 2^size bytes from `a` that strobes byte `b0` with `v0`
  // and, with `two`, byte `b1` with `v1`, and no other byte.
  function axl_axi_txn mk_wr_bytes(bit [5:0] id, bit [39:0] a, int beats, bit [2:0] size,
                                   axl_pkg::axl_burst_e burst, bit [39:0] b0, bit [7:0] v0, bit two,
                                   bit [39:0] b1, bit [7:0] v1);
    axl_axi_txn t;
    bit [15:0] lanes;
    bit [39:0] ba;
    int unsigned placed;
    t = gen.make(AXL_TXN_WRITE, 0, a, beats - 1, size, burst, id);
    placed = 0;
    for (int i = 0; i < beats; i++) begin
      t.wstrb[i] = '0;
      lanes = axl_ref_axi::beat_lanes(a, t.len, size, burst, i, cfg.port_bytes());
      for (int unsigned l = 0; l < cfg.port_bytes(); l++) begin
        if (!lanes[l]) continue;
        ba = axl_ref_axi::lane_addr(a, t.len, size, burst, i, l, cfg.port_bytes());
        if (ba == b0 || (two && ba == b1)) begin
          t.wdata[i][8*l+:8] = (ba == b0) ? v0 : v1;
          t.wstrb[i][l] = 1'b1;
          placed++;
        end
      end
    end
    if (placed != (two ? 2 : 1)) fail($sformatf("write from %h: %0d bytes strobed", a, placed));
    t.bresp = axl_pkg::AXL_RESP_OKAY;
    return t;
  endfunction

  // Waits until the second scoreboard has just folded its history into its model (it does so
  // every 64 cycles), so that a write completed a few cycles later stays in the history of
  // open writes through a round of some 30 cycles.
  task wait_fold();
    for (int k = 0; k < 200; k++) begin
      edge_();
      if (sb2.last_fold == sb2.now) return;
    end
    fail("second scoreboard: no fold of its history in 200 cycles");
  endtask

  localparam int AccPerRound = 7;  // the five accesses and the two reads of a round

  // One round of five accesses whose AW-to-B windows all overlap, at bytes x+0x1a and x+0x1b
  // (ports and IDs of the accesses as shown; cycles from the round's start):
  //   AtomicLoad ADD, 8 bytes at x+0x18   port 1, ID 48  AW 0  B 10  returns the bytes before
  //   write INCR from x+0x0c              port 0, ID 20  AW 0  B 11  1a = 30, 1b = 18
  //   write WRAP of 4-byte beats, x+0x1c  port 1, ID 21  AW 1  B 14  1a = 96 (1b not strobed)
  //   AtomicSwap, 1 byte at x+0x1a        port 1, ID 49  AW 2  B 17  writes ff, returns `s1_old`
  //   AtomicSwap, 2 bytes at x+0x1a       port 0, ID 49  AW 3  B 17  writes 0d 3e, returns `s2_old`
  // then, with `reads`, a read of the 8 bytes at x+0x18 on each port (AR 19, last R 21), which
  // returns 0d 3e at 1a, 1b on port 0 and `rd1` on port 1. Before the round x+0x18 holds 66 55 ff
  // 2b 44 33 22 11: a write completed a few cycles before the round, still held as a write
  // (`settled` 0) or, after 70 idle cycles, folded into the model's content (`settled` 1). The
  // ADD's operand is 0x1020_0000 (20 at 1a, 10 at 1b). AXI orders none of the five against another
  // (no B before another's AW, no two of one port and ID), so any serial order is legal; the legal
  // values (s1_old 96, s2_old ff 18 and rd1 0d 3e at 1a, 1b) are those of the order ADD, ID 20, ID
  // 21, 1-byte swap, 2-byte swap: at 1a ff, ADD 1f, 30, 96, swap ff (returns 96), swap 0d (returns
  // ff); at 1b 2b, ADD 3c, 18, swap 3e (returns 18). In that order the 2-byte swap's ff at 1a is
  // the 1-byte swap's data, not the byte before the round, which the ADD read. The scoreboard takes
  // the records of one cycle port by port, from port 0: with `exchange` the two swaps swap ports
  // (no ordering rule involves them), so that the 1-byte swap's record is taken first; with
  // `s2_early` the 2-byte swap completes a cycle before the 1-byte swap. `s2_old` and `rd1` hold
  // byte 1b above byte 1a.
  task atomic_order_round(string what, bit [39:0] x, bit settled, bit exchange, bit s2_early,
                          bit [7:0] s1_old, bit [15:0] s2_old, bit [15:0] rd1, bit reads,
                          bit flagged);
    axl_axi_txn acc[];
    int port[];
    int t_aw[];
    int t_b[];
    bit [5:0] load_add;
    bit [5:0] swap;
    bit [63:0] prior;
    bit [63:0] addend;
    bit [63:0] sum;
    int incr_beats;
    int bus;
    int unsigned e0;
    bus = int'(cfg.port_bytes());
    load_add = {2'b10, 1'b0, 3'(axl_ref_amo::AMO_ADD)};
    swap = 6'b11_0000;
    prior = 64'h1122_3344_2bff_5566;
    addend = 64'h0000_0000_1020_0000;
    sum = prior + addend;
    prior_write(what, mk_wr8(16, x + 40'h18, prior, 1'b0, axl_pkg::AXL_RESP_OKAY), settled);
    e0 = sb2.n_errors;
    acc = new[AccPerRound];
    // Beats of the port's width from x+0x0c up to the one holding x+0x1b.
    incr_beats = int'(((40'h1b & ~40'(bus - 1)) - (40'h0c & ~40'(bus - 1))) / 40'(bus)) + 1;
    acc[0] = mk_amo(48, load_add, x + 40'h18, addend, 0, prior);
    acc[1] = mk_wr_bytes(
        20,
        x + 40'h0c,
        incr_beats,
        cfg.port_size(),
        axl_pkg::AXL_BURST_INCR,
        x + 40'h1a,
        8'h30,
        1'b1,
        x + 40'h1b,
        8'h18
    );
    acc[2] = mk_wr_bytes(21, x + 40'h1c, 2, 3'd2, axl_pkg::AXL_BURST_WRAP, x + 40'h1a, 8'h96, 1'b0,
                         x + 40'h1b, 8'h00);
    // Listed port 0 first: the order in which the monitors' records are queued in one cycle.
    acc[3] = mk_amo(49, swap, x + 40'h1a, 64'h3e0d, 0, 64'(s2_old), axl_pkg::AXL_RESP_OKAY, 3'd1);
    acc[4] = mk_amo(49, swap, x + 40'h1a, 64'hff, 0, 64'(s1_old), axl_pkg::AXL_RESP_OKAY, 3'd0);
    if (exchange) begin
      axl_axi_txn t;
      t = acc[3];
      acc[3] = acc[4];
      acc[4] = t;
    end
    acc[5] = mk_rd8(50, x + 40'h18, {sum[63:32], 16'h3e0d, sum[15:0]}, 1'b0);
    acc[6] = mk_rd8(50, x + 40'h18, {sum[63:32], rd1, sum[15:0]}, 1'b0);
    port = {1, 0, 1, 0, 1, 0, 1};
    t_aw = {0, 0, 1, 3, 2, 19, 19};
    t_b = {10, 11, 14, 17, 17, 21, 21};
    if (exchange) begin
      t_aw[3] = 2;
      t_aw[4] = 3;
    end
    // The 2-byte swap is acc[3], or acc[4] when exchanged.
    if (s2_early && !exchange) t_b[3] = 16;
    if (s2_early && exchange) t_b[4] = 16;
    if (!reads) begin
      t_aw[5] = -1;
      t_aw[6] = -1;
      t_b[5]  = -1;
      t_b[6]  = -1;
    end
    play_round(what, acc, port, t_aw, t_b, 21, x + 40'h1a, settled, t_b[1]);
    round_verdict(what, e0, flagged);
  endtask

  // The write of the bytes before a round: completed a few cycles before it, so that it is still
  // held as a write through the round or, with `settled`, after 70 idle cycles, folded into the
  // model's content.
  task prior_write(string what, axl_axi_txn w, bit settled);
    if (!settled) wait_fold();
    one_op({what, ": bytes before the round"}, w, 1'b0);
    if (settled) repeat (70) edge_();
  endtask

  // Queues the records of a round, cycles 0 to `last_c`: access i's address handshake at cycle
  // t_aw[i] and its completion at t_b[i] (-1: never), on port port[i]. Up to cycle `chk_c`, the
  // first B of a write of the round, byte `chk_byte` before it must be in the state that
  // `settled` names (after that B no fold settles it before the round's checks).
  task play_round(string what, axl_axi_txn acc[], int port[], int t_aw[], int t_b[], int last_c,
                  bit [39:0] chk_byte, bit settled, int chk_c);
    for (int c = 0; c <= last_c; c++) begin
      edge_();
      if (c == chk_c && sb2.hist.exists(chk_byte) == settled) begin
        fail($sformatf(
             "%s: byte %h %s held as a write before the round",
             what,
             chk_byte,
             settled ? "still" : "no longer"
             ));
      end
      foreach (acc[i]) if (t_aw[i] == c) start_(acc[i], port[i]);
      foreach (acc[i]) if (t_b[i] == c) done_(acc[i], port[i]);
    end
  endtask

  // The verdict of a round that started with `e0` mismatches, and the second scoreboard idle.
  task round_verdict(string what, int unsigned e0, bit flagged);
    expect_flag(what, e0, flagged);
    $display("%s: atomic order: %s: %0d mismatches", name, what, sb2.n_errors - e0);
    if (!sb2.idle()) fail($sformatf("%s: second scoreboard not idle after the round", what));
  endtask

  task atomic_order_checks();
    bit [39:0] x;
    string st;
    string ord;
    x = base + 40'h8000;
    // Legal: the values of the serial order above, with the byte before the round held as a
    // write or settled, and whichever swap's record the scoreboard takes first.
    for (int s = 0; s < 2; s++) begin
      st = (s == 0) ? "held" : "settled";
      atomic_order_round({"overlapping atomics (", st, ")"}, x, 1'(s), 1'b0, 1'b0, 8'h96, 16'h18ff,
                         16'h3e0d, 1'b1, 1'b0);
      x += 40'h40;
      atomic_order_round({"overlapping atomics, 1-byte swap taken first (", st, ")"}, x, 1'(s),
                         1'b1, 1'b0, 8'h96, 16'h18ff, 16'h3e0d, 1'b1, 1'b0);
      x += 40'h40;
      atomic_order_round({"overlapping atomics, 2-byte swap completes first (", st, ")"}, x, 1'(s),
                         1'b0, 1'b1, 8'h96, 16'h18ff, 16'h3e0d, 1'b1, 1'b0);
      x += 40'h40;
    end
    // Illegal, in either order of the swaps' records; a wrong old value of an atomic without
    // the reads after the round, so that the atomics' own check must flag it.
    for (int e = 0; e < 2; e++) begin
      ord = (e == 0) ? "" : ", 1-byte swap taken first";
      // The 2-byte swap returns 2b at 1b, as the ADD did, and both changed it: only the write
      // before the round wrote 2b there, and the two cannot both follow it directly (a lost
      // update).
      atomic_order_round({"lost update at 1b", ord}, x, 1'b0, 1'(e), 1'b0, 8'h96, 16'h2bff,
                         16'h3e0d, 1'b0, 1'b1);
      x += 40'h40;
      // The 1-byte swap returns 5c at 1a, which no write or atomic of the round wrote and the
      // byte did not hold before it (ff; ADD 1f, 30, 96, swap ff, swap 0d).
      atomic_order_round({"swap returns a value never written", ord}, x, 1'b0, 1'(e), 1'b0, 8'h5c,
                         16'h18ff, 16'h3e0d, 1'b0, 1'b1);
      x += 40'h40;
      // A read whose AR follows every B of the round returns 2b at 1b: the write before the
      // round completed before every AW of the round, so the ADD's write of 1b, whose B came
      // before the read's AR, follows it and hides 2b.
      atomic_order_round({"stale value at 1b after the round", ord}, x, 1'b0, 1'(e), 1'b0, 8'h96,
                         16'h18ff, 16'h2b0d, 1'b1, 1'b1);
      x += 40'h40;
      // A read after the round returns 96 at 1a: the 1-byte swap returned 96, which only the
      // write of ID 21 wrote, and changed it; so that write precedes the swap, whose B came
      // before the read's AR, and 96 is hidden.
      atomic_order_round({"stale value at 1a that the 1-byte swap replaced", ord}, x, 1'b0, 1'(e),
                         1'b0, 8'h96, 16'h18ff, 16'h3e96, 1'b1, 1'b1);
      x += 40'h40;
    end
    for (int h = 0; h < 2; h++) begin
      pend_src_round("swap data taken for an earlier atomic's old value", x, 1'(h), 8'h40, 1'b0);
      x += 40'h40;
      pend_src_round("two atomics returning the value before them", x, 1'(h), 8'h55, 1'b1);
      x += 40'h40;
    end
    sb2.report();
  endtask

  // Three 1-byte atomics at x+0x10, which holds 40 before them (a write completed before the
  // round, still held as a write or, with `settled`, folded into the model), all overlapping
  // (cycles from the round's start):
  //   AtomicLoad ADD 01  port 0, ID 48  AW 0  B 10  returns 40
  //   AtomicLoad ADD 02  port 1, ID 48  AW 1  B 11  returns 40
  //   AtomicSwap `sw`    port 0, ID 49  AW 2  B 12  returns 42
  // then a read of the 8 bytes from x+0x10 on port 1 (AR 14, last R 16) returning 41 there.
  // With `sw` = 40 the order second ADD (40 to 42), swap (reads 42, writes 40), first ADD (reads
  // 40, writes 41) gives every value: the first ADD's 40 is the swap's data, not the byte before
  // the round, so the two ADDs did not both follow that one write. With `sw` = 55 no atomic
  // writes 40, both ADDs read the byte before them and both changed it: a lost update, which must
  // be flagged.
  task pend_src_round(string what, bit [39:0] x, bit settled, bit [7:0] sw, bit flagged);
    axl_axi_txn acc[];
    int port[];
    int t_aw[];
    int t_b[];
    int unsigned e0;
    bit [39:0] b;
    bit [63:0] rv;
    bit [5:0] load_add;
    string tag;
    tag = {what, settled ? " (settled)" : " (held)"};
    b = x + 40'h10;
    load_add = {2'b10, 1'b0, 3'(axl_ref_amo::AMO_ADD)};
    prior_write(tag, mk_wr_bytes(16, b, 1, 3'd0, axl_pkg::AXL_BURST_INCR, b, 8'h40, 1'b0, b, 8'h00),
                settled);
    e0 = sb2.n_errors;
    acc = new[4];
    acc[0] = mk_amo(48, load_add, b, 64'h01, 0, 64'h40, axl_pkg::AXL_RESP_OKAY, 3'd0);
    acc[1] = mk_amo(48, load_add, b, 64'h02, 0, 64'h40, axl_pkg::AXL_RESP_OKAY, 3'd0);
    acc[2] = mk_amo(49, 6'b11_0000, b, 64'(sw), 0, 64'h42, axl_pkg::AXL_RESP_OKAY, 3'd0);
    rv = m2.get_value(b, 8);  // the bytes after b are never written
    rv[7:0] = 8'h41;
    acc[3] = mk_rd8(50, b, rv, 1'b0);
    port = {0, 1, 0, 1};
    t_aw = {0, 1, 2, 14};
    t_b = {10, 11, 12, 16};
    play_round(tag, acc, port, t_aw, t_b, 16, b, settled, t_b[0]);
    round_verdict(tag, e0, flagged);
  endtask

  // ------------------------------------------------------------------------------------------
  // Storage error injector
  // ------------------------------------------------------------------------------------------
  // A full-line write allocates the line; once the merge buffer has drained it into the data
  // array, two data bits of word 0 are flipped in every way of its set (only the way holding
  // the line matters). Poison is per 64-bit word (architecture, "Poison and error
  // containment"): its read must answer SLVERR on the beats whose bytes overlap word 0 and
  // OKAY on every other beat; the reference model is told that word 0 is poisoned.
  task injector_check();
    axl_axi_txn t;
    bit [33:0] l;
    int bank;
    int set;
    int n0;
    l = 34'h0_0042_1357;
    do_txn(gen.line_write(0, l, 6'd1));
    ctrl.wait_cycles(64);
    bank = int'(env.ref_mem.map.bank_of(l));
    set  = int'(env.ref_mem.map.set_of(l));
    n0   = ctrl.inj_count;
    for (int w = 0; w < int'(cfg.num_ways); w++) ctrl.inject_data(bank, set, w, 0, 3, 17);
    expect_eq("injections performed", longint'(ctrl.inj_count) - longint'(n0),
              longint'(cfg.num_ways));
    env.ref_mem.poison_word({l, 6'd0}, ctrl.cycle);
    t = gen.line_read(0, l, 6'd2);
    do_txn(t);
    foreach (t.rresp[i]) begin
      // Beat i of a line read covers bytes [i * port_bytes, (i + 1) * port_bytes): only beat 0
      // overlaps word 0 (bytes 0 to 7) on a port of 8 or more bytes.
      axl_pkg::axl_resp_e exp;
      exp = (i == 0) ? axl_pkg::AXL_RESP_SLVERR : axl_pkg::AXL_RESP_OKAY;
      if (t.rresp[i] != exp) begin
        fail($sformatf(
             "injected double-bit error in word 0: beat %0d answered %0d, expected %0d",
             i,
             t.rresp[i],
             exp
             ));
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // APB driver
  // ------------------------------------------------------------------------------------------
  // The ID register reads 0x4158_4C32 (registers document, "Register map").
  task apb_check();
    axl_apb_driver apb;
    bit [31:0] v;
    bit err;
    apb = new(cfg.apb_vif);
    fork
      apb.init();
      apb.read(12'h000, v, err);
    join
    if (err || v != 32'h4158_4c32) begin
      fail($sformatf("APB read of ID right after init(): %h, PSLVERR %0d", v, err));
    end
    apb.read(12'h000, v, err);
    if (err || v != 32'h4158_4c32) fail($sformatf("APB read of ID: %h, PSLVERR %0d", v, err));
  endtask

endclass
