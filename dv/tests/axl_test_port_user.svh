// port_user: the per-port default partition and prefetch hint (registers document, "Per-port
// default partition and prefetch hint"; architecture, "AxUSER").
//
// Every access of this test carries AxUSER = 0 (partition 0, normal hint), as from a requester
// that ties it off. Occupancy is read once every bank has been idle (settle), since a write is
// acknowledged before its line is installed. Steps 2 and 3 run with the prefetcher off
// (CTRL.PF_ENABLE = 0): the normal hint of the tied-off AxUSER trains it, and its fills would
// count in PMU_OCC0. Checks, with nothing else in flight:
// 1. PORT_USERn reset to 0 for every port; a port at or above NumPorts reads 0 after a write.
// 2. With PORT_USERp = {EN, HINT none, PART 1} on the last port p, whole-line writes of fresh
//    lines from p allocate in partition 1 and those from port 0 in partition 0: PMU_OCC1 and
//    PMU_OCC0 each grow by the number of lines (registers document, "Partition occupancy"); a
//    clean and invalidate of partition 1 puts exactly p's lines in DRAM (their data from the
//    reference model) and leaves PMU_OCC1 at its value before, and p's lines read back from
//    DRAM afterwards (scoreboard).
// 3. With EN = 0 again, the same writes from p allocate in partition 0.
// 4. Prefetch hint: an ascending stream of demand reads from p with PORT_USERp = {EN, HINT
//    none} issues no prefetch (PMU event PF_ISSUED); the same stream shape on fresh lines with
//    {EN, HINT normal} issues prefetches.
class axl_test_port_user extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0360_0000;
  localparam int N = 12;  // lines per step
  localparam int StreamLines = 24;  // demand reads of a prefetch step
  localparam bit [11:0] RegCtrl = 12'h010;
  localparam bit [31:0] CtrlPfEnable = 32'h0000_0001;
  localparam bit [11:0] RegPortUser0 = 12'h060;
  localparam bit [11:0] RegPmuCtrl = 12'h200;
  localparam bit [11:0] RegPmuEvtsel0 = 12'h280;
  localparam bit [11:0] RegPmuOcc0 = 12'h300;
  localparam bit [31:0] UserEn = 32'h8000_0000;
  localparam bit [4:0] EvPfIssued = 5'd16;

  int port;  // the port under test: the last one

  function new(axl_env_cfg cfg);
    super.new("port_user", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 40;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  function bit [33:0] region(int r);
    return Base + 34'(r * 256);
  endfunction

  function bit [31:0] user_reg(bit [2:0] part, axl_pkg::axl_pf_hint_e hint, bit en);
    return (en ? UserEn : 32'd0) | (32'(hint) << 3) | 32'(part);
  endfunction

  task writes(int p, bit [33:0] lo, int n);
    axl_axi_txn t;
    for (int i = 0; i < n; i++) begin
      t = gen.line_write(p, lo + 34'(i), 6'(i % 8));
      t.user = 5'd0;
      submit(t);
    end
    env.wait_quiet();
  endtask

  task reads(int p, bit [33:0] lo, int n, int gap);
    axl_axi_txn t;
    for (int i = 0; i < n; i++) begin
      t = gen.line_read(p, lo + 34'(i), 6'(8 + i % 8));
      t.user = 5'd0;
      do_txn(t);
      ctrl.wait_cycles(gap);
    end
    env.wait_quiet();
  endtask

  // Waits until every bank has been idle. A write that allocates is acknowledged at its
  // allocation and installed later, when its MSHR retires (bank document, "Pipeline" and "MSHR
  // file"), so the B responses do not mean that the lines are resident. Writing PART_WAYS0 with
  // its own value starts a partition drain, whose DRAIN_BUSY clears once every bank has
  // reported idle (no request, MSHR, write-back or merge-buffer entry in flight; registers
  // document, "Partition drain").
  task settle();
    bit [31:0] m;
    reg_rd(RegPartWays0, m);
    reg_wr(RegPartWays0, m);
    wait_drain();
  endtask

  task occ(int unsigned part, output int unsigned lines);
    bit [31:0] d;
    settle();
    ctrl.wait_cycles(8);  // occupancy lags the banks by two cycles
    reg_rd(RegPmuOcc0 + 12'(4 * part), d);
    lines = d[15:0];
  endtask

  task pf_issued(bit [33:0] lo, bit [31:0] user, output longint n);
    bit [31:0] lo_cnt;
    bit [31:0] hi_cnt;
    reg_wr(RegPortUser0 + 12'(4 * port), user);
    reg_wr(RegPmuEvtsel0, {8'hFF, 8'h3F, 11'd0, EvPfIssued});
    reg_wr(RegPmuCtrl, 32'h3);
    reads(port, lo, StreamLines, 40);
    ctrl.wait_cycles(400);  // prefetches of the last reads
    env.wait_quiet();
    reg_wr(RegPmuCtrl, 32'h0);
    reg_rd(RegPmuEvtsel0 + 12'd4, lo_cnt);
    reg_rd(RegPmuEvtsel0 + 12'd8, hi_cnt);
    n = longint'({hi_cnt[15:0], lo_cnt});
  endtask

  virtual task body();
    bit [31:0] d;
    bit [31:0] ctrl_val;
    int unsigned occ0_a;
    int unsigned occ1_a;
    int unsigned occ0_b;
    int unsigned occ1_b;
    longint n_none;
    longint n_normal;
    port = int'(cfg.num_ports) - 1;
    apb_start();
    // 1. Reset values; absent ports.
    for (int n = 0; n < 4; n++) begin
      reg_rd(RegPortUser0 + 12'(4 * n), d);
      if (d != 0) fail($sformatf("PORT_USER%0d reset value %h", n, d));
      if (n >= int'(cfg.num_ports)) begin
        reg_wr(RegPortUser0 + 12'(4 * n), user_reg(3'd1, axl_pkg::AXL_PF_NONE, 1'b1));
        reg_rd(RegPortUser0 + 12'(4 * n), d);
        if (d != 0) fail($sformatf("PORT_USER%0d of an absent port reads %h", n, d));
      end
    end
    // 2. Port default partition 1, with the prefetcher off.
    reg_rd(RegCtrl, ctrl_val);
    reg_wr(RegCtrl, ctrl_val & ~CtrlPfEnable);
    reg_wr(RegPortUser0 + 12'(4 * port), user_reg(3'd1, axl_pkg::AXL_PF_NONE, 1'b1));
    reg_rd(RegPortUser0 + 12'(4 * port), d);
    if (d != user_reg(3'd1, axl_pkg::AXL_PF_NONE, 1'b1)) begin
      fail($sformatf("PORT_USER%0d reads %h after the write", port, d));
    end
    occ(0, occ0_a);
    occ(1, occ1_a);
    writes(port, region(0), N);
    if (port != 0) writes(0, region(1), N);
    occ(0, occ0_b);
    occ(1, occ1_b);
    if (occ1_b != occ1_a + N) begin
      fail($sformatf(
           "PMU_OCC1 %0d after %0d lines of port %0d in partition 1, before %0d",
           occ1_b,
           N,
           port,
           occ1_a
           ));
    end
    if (port != 0 && occ0_b != occ0_a + N) begin
      fail($sformatf("PMU_OCC0 %0d after %0d lines of port 0, before %0d", occ0_b, N, occ0_a));
    end
    mnt_begin();
    mnt_part(MntCleanInval, 1);
    mnt_wait();
    void'(check_dram_lines(region(0), region(0) + 34'(N - 1), "partition 1 clean and invalidate"));
    occ(1, occ1_b);
    if (occ1_b != occ1_a)
      fail($sformatf("PMU_OCC1 %0d after its clean, %0d before", occ1_b, occ1_a));
    for (int i = 0; i < N; i++) dram_poke_line(region(0) + 34'(i));
    reads(port, region(0), N, 0);
    // 3. The default off: the port's AxUSER (partition 0) again.
    reg_wr(RegPortUser0 + 12'(4 * port), user_reg(3'd1, axl_pkg::AXL_PF_NONE, 1'b0));
    occ(0, occ0_a);
    occ(1, occ1_a);
    writes(port, region(2), N);
    occ(0, occ0_b);
    occ(1, occ1_b);
    if (occ1_b != occ1_a || occ0_b != occ0_a + N) begin
      fail($sformatf(
           "with PORT_USER%0d.EN = 0: PMU_OCC0 %0d -> %0d, PMU_OCC1 %0d -> %0d",
           port,
           occ0_a,
           occ0_b,
           occ1_a,
           occ1_b
           ));
    end
    // 4. The default hint, with the prefetcher on again.
    reg_wr(RegCtrl, ctrl_val);
    pf_issued(region(3), user_reg(3'd0, axl_pkg::AXL_PF_NONE, 1'b1), n_none);
    pf_issued(region(5), user_reg(3'd0, axl_pkg::AXL_PF_NORMAL, 1'b1), n_normal);
    note($sformatf("prefetches issued: %0d with hint none, %0d with hint normal", n_none, n_normal
         ));
    if (n_none != 0) fail($sformatf("%0d prefetches issued with the default hint none", n_none));
    if (n_normal == 0) fail("no prefetch issued with the default hint normal");
    reg_wr(RegPortUser0 + 12'(4 * port), 32'd0);
  endtask

endclass
