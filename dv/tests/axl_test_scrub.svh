// scrub: the patrol scrubber at the top level (bank document, "Errors": patrol scrubber, error
// records; registers document, "Error record queue", "Corrected-error counters", "Error
// injection", "Interrupts").
//
// 1. Dropped steps: right after reset the walk is at set 0. A line of set 0 of bank 0 is made
//    resident, SCRUB_INTERVAL is set to 1 with the scrubber off, a train of back-to-back
//    AtomicLoad-adds to that line is started and the scrubber is switched on while it runs
//    (the step that meets the previous atomic at S3 is dropped and issued again). The
//    scoreboard checks every atomic's old value.
// 2. Corrected errors: three resident lines of bank B (the last bank). A register-armed
//    single-bit injection, carried by a whole-line write of line A, is found by the scrubber:
//    a record of kind AXL_ERR_DATA_CORR, source AXL_ESRC_SCRUB, line A and the injected word;
//    ERR_CE_COUNTB counts it. A second one in line C (a check bit) brings the count to
//    ERR_CE_THRESH = 2: IRQ_STATUS.CE_THRESH and irq_err_o (enabled); any write clears the
//    count. Reads of A and C answer OKAY with the written data (scoreboard).
// 3. Uncorrectable error: a double-bit injection into line L is found by the scrubber (kind
//    AXL_ERR_DATA_UNCORR, UE, source scrub); a read answers SLVERR on that word's beats only.
// 4. Record queue overflow: six reads of L without releasing a record fill the four-entry
//    queue: ERR_STATUS.COUNT = 4, ERR_LOST >= 2, IRQ_STATUS.ERR_OVF, and a drained record has
//    OF; a write clears ERR_LOST. A whole-line write repairs L (OKAY read-back).
// 5. Live traffic: random traffic on every port and trains of single-beat read hits from
//    every port keep the bank's S1 busy with the scrubber on at SCRUB_INTERVAL 4 (urgent
//    steps), while the interval is changed to 200 and then to 3; the scoreboard checks every
//    beat. A single-bit error injected at the end is still found and reported by the scrubber.
// 6. Saturation: SCRUB_INTERVAL 300 (a step turns urgent after 255 cycles at S1), read hit
//    trains from every port to bank B with misses of that bank (fills) spread over them; data
//    checked by the scoreboard, no uncorrectable record.
// Injections are armed for the bank's next data-array write while no other access of the test
// is in flight; every access of the test carries the prefetch hint AXL_PF_NONE so that no
// prefetch fill takes the injection.
class axl_test_scrub extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h0310_0000;
  localparam bit [11:0] RegScrubInterval = 12'h014;
  localparam bit [11:0] RegErrLost = 12'h0D0;
  localparam bit [11:0] RegErrCeThresh = 12'h0D4;
  localparam bit [11:0] RegErrCeCount0 = 12'h0E0;
  localparam int unsigned IrqErrCorr = 0;
  localparam int unsigned IrqCeThresh = 4;
  localparam int unsigned IrqErrOvf = 5;
  localparam bit [31:0] CtrlPfScrub = 32'h3;  // CTRL.PF_ENABLE, CTRL.SCRUB_ENABLE
  localparam bit [31:0] CtrlPf = 32'h1;
  localparam bit [2:0] SrcScrub = 3'(axl_pkg::AXL_ESRC_SCRUB);
  localparam int NSatMiss = 240;  // misses of the saturation phase, 12 cycles apart

  int n_txns;
  int unsigned bank;
  longint pass_cycles;  // upper bound of one scrub pass over a bank at the quiet interval

  function new(axl_env_cfg cfg);
    super.new("scrub", cfg);
    axuser = user_no_prefetch();
    n_txns = 600;
  endfunction

  virtual function void configure();
    void'($value$plusargs("txns=%d", n_txns));
    cfg.min_reads = 16;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  // Quiet-phase interval: a pass over a bank visits every (set, way) once.
  function int unsigned quiet_interval();
    return 2;
  endfunction

  // Waits until a record of `kind`, source `src`, line `l` and word `w` has been read from the
  // queue (releasing every record on the way), within `passes` scrub passes.
  task wait_rec(bit [2:0] kind, bit [2:0] src, bit [33:0] l, int w, int passes, string what);
    longint t0;
    t0 = ctrl.cycle;
    while (ctrl.cycle - t0 < longint'(passes) * pass_cycles) begin
      err_drain();
      foreach (recs[i]) begin
        if (recs[i].kind == kind && recs[i].src == src && recs[i].line == l &&
            (w < 0 || int'(recs[i].word) == w)) begin
          note($sformatf("%s: record found after %0d cycles", what, ctrl.cycle - t0));
          return;
        end
      end
      ctrl.wait_cycles(200);
    end
    fail($sformatf(
         "%s: no record of kind %0d, source %0d, line %h, word %0d within %0d cycles",
         what,
         kind,
         src,
         l,
         w,
         longint'(passes) * pass_cycles
         ));
  endtask

  // Arms a data injection in `bank`, performs it with a whole-line write of `l` and waits for
  // it (nothing else of the test in flight, so that write is the bank's next array write).
  task inject_line(bit [33:0] l, int unsigned word, int unsigned bitpos, bit dbl);
    env.wait_quiet();
    ctrl.wait_cycles(400);
    inj_arm(bank, word, bitpos, dbl);
    write_bytes(0, l, 0, 64);
    inj_wait();
  endtask

  task phase_drop();
    bit [33:0] q[$];
    axl_axi_txn a[$];
    lines_of_set(Base, 0, 0, 1, q);
    write_bytes(0, q[0], 0, 64);
    env.wait_quiet();
    reg_wr(RegScrubInterval, 32'd1);
    for (int i = 0; i < 96; i++) begin
      a.push_back(atomic(0, {2'b10, 1'b0, 3'd0}, {q[0], 6'd8}, 3'd3, 64'(i + 1), '0, 6'd9));
      a[i].user = axuser;
      submit(a[i]);
    end
    while (!a[4].done) ctrl.wait_cycles(1);
    reg_wr(RegCtrl, CtrlPfScrub);
    wait_all(a);
    foreach (a[i]) begin
      if (a[i].bresp != axl_pkg::AXL_RESP_OKAY) begin
        fail($sformatf("atomic %s answered %0d with the scrubber on", a[i].sprint(), a[i].bresp));
      end
    end
    reg_wr(RegCtrl, CtrlPf);
    note("atomic train with the scrubber starting at set 0 done");
  endtask

  task phase_corr(bit [33:0] la, bit [33:0] lc);
    bit [31:0] d;
    reg_wr(RegCtrl, CtrlPf);
    reg_wr(RegScrubInterval, 32'(quiet_interval()));
    inject_line(la, 1, 7, 1'b0);
    reg_wr(RegCtrl, CtrlPfScrub);
    wait_rec(3'(axl_pkg::AXL_ERR_DATA_CORR), SrcScrub, la, 1, 3, "single-bit error in line A");
    reg_rd(RegErrCeCount0 + 12'(4 * bank), d);
    if (d[15:0] < 1) fail($sformatf("ERR_CE_COUNT%0d = %0d after a corrected error", bank, d));
    reg_rd(RegIrqStatus, d);
    if (!d[IrqErrCorr]) fail($sformatf("IRQ_STATUS %h: ERR_CORR not set", d));
    read_expect(0, la, 8'h00, "line A after the scrubber corrected it");
    // Second corrected error, in a check bit of word 6 of line C.
    reg_wr(RegCtrl, CtrlPf);
    inject_line(lc, 6, 66, 1'b0);
    reg_wr(RegCtrl, CtrlPfScrub);
    wait_rec(3'(axl_pkg::AXL_ERR_DATA_CORR), SrcScrub, lc, 6, 3, "single-bit error in line C");
    reg_rd(RegErrCeCount0 + 12'(4 * bank), d);
    if (d[15:0] < 2) fail($sformatf("ERR_CE_COUNT%0d = %0d after two corrected errors", bank, d));
    reg_rd(RegIrqStatus, d);
    if (!d[IrqCeThresh]) fail($sformatf("IRQ_STATUS %h: CE_THRESH not set at the threshold", d));
    ctrl.wait_cycles(4);
    if (ctrl.irq_err !== 1'b1) fail("irq_err_o low with CE_THRESH pending and enabled");
    reg_wr(RegErrCeCount0 + 12'(4 * bank), 32'd0);
    reg_wr(RegIrqStatus, 32'(1) << IrqCeThresh);
    reg_rd(RegIrqStatus, d);
    if (d[IrqCeThresh]) fail($sformatf("IRQ_STATUS %h: CE_THRESH not cleared", d));
    ctrl.wait_cycles(4);
    if (ctrl.irq_err !== 1'b0) fail("irq_err_o high with only disabled status bits set");
    read_expect(0, lc, 8'h00, "line C after the scrubber corrected it");
  endtask

  task phase_uncorr(bit [33:0] l);
    bit [31:0] d;
    bit [31:0] lost;
    bit seen_of;
    reg_wr(RegCtrl, CtrlPf);
    inject_line(l, 3, 30, 1'b1);
    model_poison(l, 3);
    reg_wr(RegCtrl, CtrlPfScrub);
    wait_rec(3'(axl_pkg::AXL_ERR_DATA_UNCORR), SrcScrub, l, 3, 3, "double-bit error in line L");
    foreach (recs[i]) begin
      if (recs[i].kind == 3'(axl_pkg::AXL_ERR_DATA_UNCORR) && !recs[i].ue) begin
        fail("uncorrectable data record without UE");
      end
    end
    // Overflow: stop the scrubber (its records would only add to the count), then six
    // reporting reads without releasing a record.
    reg_wr(RegCtrl, CtrlPf);
    env.wait_quiet();
    ctrl.wait_cycles(100);
    err_drain();
    recs.delete();
    reg_wr(RegErrLost, 32'd0);
    reg_wr(RegIrqStatus, 32'hFF);
    for (int i = 0; i < 6; i++) read_expect(0, l, 8'h08, "poisoned line L");
    ctrl.wait_cycles(50);
    reg_rd(RegErrStatus, d);
    if (!d[0] || d[14:12] != 3'd4) begin
      fail($sformatf("ERR_STATUS %h after six error records: expected V and COUNT 4", d));
    end
    reg_rd(RegErrLost, lost);
    if (lost[15:0] < 2) fail($sformatf("ERR_LOST = %0d after six records into four", lost));
    reg_rd(RegIrqStatus, d);
    if (!d[IrqErrOvf]) fail($sformatf("IRQ_STATUS %h: ERR_OVF not set after a lost record", d));
    err_drain();
    seen_of = 1'b0;
    foreach (recs[i]) if (recs[i].of) seen_of = 1'b1;
    if (recs.size() != 4) fail($sformatf("%0d records drained, expected 4", recs.size()));
    if (!seen_of) fail("no drained record has OF after lost records");
    reg_wr(RegErrLost, 32'd1);
    reg_rd(RegErrLost, lost);
    if (lost[15:0] != 0) fail($sformatf("ERR_LOST = %0d after a write", lost));
    // Repair: a whole-line write replaces the poisoned word. The write itself may report the
    // word it found uncorrectable when it reached the line; an access after it must not.
    recs.delete();
    write_bytes(0, l, 0, 64);
    ctrl.wait_cycles(50);
    err_drain();
    if (recs.size() > 0) note($sformatf("%0d records from the repairing write", recs.size()));
    recs.delete();
    read_expect(0, l, 8'h00, "line L after a whole-line write");
    ctrl.wait_cycles(50);
    err_drain();
    foreach (recs[i]) begin
      if (recs[i].ue && recs[i].line == l) begin
        fail(
            $sformatf(
            "line %h: uncorrectable record (source %0d) from a read after the write", l, recs[i].src
            ));
      end
    end
    recs.delete();
  endtask

  // Single-beat read hits of the resident lines from every port, back to back.
  task hit_train(bit [33:0] lines[$], int n);
    axl_axi_txn t [$];
    axl_axi_txn x;
    for (int i = 0; i < n; i++) begin
      for (int p = 0; p < int'(cfg.num_ports); p++) begin
        x = gen.make(
            AXL_TXN_READ,
            p,
            {
              lines[i%lines.size()], 6'(8 * (i % 8))
            },
            0,
            3'd3,
            axl_pkg::AXL_BURST_INCR,
            6'(32 + p)
        );
        x.user = axuser;
        submit(x);
        t.push_back(x);
      end
    end
    wait_all(t);
  endtask

  task phase_live(bit [33:0] lines[$]);
    reg_wr(RegScrubInterval, 32'd4);
    reg_wr(RegCtrl, CtrlPfScrub);
    fork
      stream_random(n_txns, 6);
      hit_train(lines, 200);
      begin
        ctrl.wait_cycles(1500);
        reg_wr(RegScrubInterval, 32'd200);
        ctrl.wait_cycles(1500);
        reg_wr(RegScrubInterval, 32'd3);
      end
    join
    hit_train(lines, 100);
    env.wait_quiet();
    err_drain();
    foreach (recs[i]) begin
      if (recs[i].ue) fail("uncorrectable record during live traffic without an injection");
    end
    recs.delete();
    // The scrubber still finds an error after the interval changes.
    reg_wr(RegCtrl, CtrlPf);
    reg_wr(RegScrubInterval, 32'(quiet_interval()));
    inject_line(lines[0], 4, 12, 1'b0);
    reg_wr(RegCtrl, CtrlPfScrub);
    wait_rec(3'(axl_pkg::AXL_ERR_DATA_CORR), SrcScrub, lines[0], 4, 3,
             "single-bit error after the live phase");
    read_expect(0, lines[0], 8'h00, "line A after the live phase");
    reg_wr(RegCtrl, CtrlPf);
  endtask

  // Saturation: at an interval above 255 a step becomes urgent after 255 cycles at S1; read hit
  // trains from every port keep S1 busy while misses of the same bank bring fills, which go
  // ahead of an urgent step, so that a step also waits at the saturated age.
  task phase_saturate(bit [33:0] lines[$]);
    bit [33:0] q[$];
    reg_wr(RegScrubInterval, 32'd300);
    reg_wr(RegCtrl, CtrlPfScrub);
    for (int s = 0; s < NSatMiss; s++) begin
      lines_of_set(Base + 34'h8000 + 34'(s) * 34'h1_0000, bank, 9 + s % 4, 1, q);
      begin
        axl_axi_txn t;
        t = gen.line_read(s % int'(cfg.num_ports), q[0], 6'(40 + s % 8));
        t.user = axuser;
        q.delete();
        fork
          begin
            ctrl.wait_cycles(12 * s);
            submit(t);
          end
        join_none
      end
    end
    hit_train(lines, 1500);
    env.wait_quiet();
    reg_wr(RegCtrl, CtrlPf);
    reg_wr(RegScrubInterval, 32'(quiet_interval()));
  endtask

  virtual task body();
    bit [33:0] q[$];
    bit [33:0] lines[$];
    axl_ref_map m;
    int steps;
    int ivl;
    m = env.ref_mem.map;
    bank = cfg.num_banks - 1;
    // Every (set, way) of a bank once, each step at least the interval apart, plus the
    // accesses of the test competing for S1.
    steps = int'(m.sets * cfg.num_ways);
    ivl = int'(quiet_interval()) + 1;
    pass_cycles = longint'(4 * steps * ivl + 2000);
    apb_start();
    reg_wr(RegIrqStatus, 32'hFF);
    reg_wr(RegErrLost, 32'd0);
    for (int k = 0; k < int'(cfg.num_banks); k++) reg_wr(RegErrCeCount0 + 12'(4 * k), 32'd0);
    reg_wr(RegErrCeThresh, 32'd2);
    reg_wr(RegIrqEnable, 32'(1) << IrqCeThresh);
    phase_drop();
    err_drain();
    recs.delete();
    reg_wr(RegErrCeCount0, 32'd0);
    reg_wr(RegIrqStatus, 32'hFF);
    for (int s = 0; s < 3; s++) begin
      lines_of_set(Base + 34'h1000, bank, 5 + 4 * s, 1, q);
      lines.push_back(q[0]);
      write_bytes(0, q[0], 0, 64);
    end
    phase_corr(lines[0], lines[1]);
    phase_uncorr(lines[2]);
    phase_live(lines);
    phase_saturate(lines);
    err_drain();
    foreach (recs[i]) begin
      if (recs[i].ue) fail("uncorrectable record during the saturation phase without an injection");
    end
  endtask

endclass
