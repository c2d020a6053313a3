// inj_tag_miss: register-armed tag injections carried by a line allocation (registers document,
// "Error injection": the named bank flips the codeword bits on its next write of the tag array,
// or with AT_SETWAY on the next write of that set and way, and the flipped bits are found by
// the next read or scrub of that codeword and reported as an error record like any other; the
// sequence makes the bank write the array, for example by a write to a line of that bank, then
// reads the line or lets the scrubber reach it. Bank document, "Errors": a single-bit tag error
// is corrected and reported, AXL_ERR_TAG_CORR, and corrected in place; a double-bit one makes
// the way invalid for the lookup and preferred for allocation, and is reported as
// AXL_ERR_TAG_LOST with the set and the way at every lookup of the set until the way is written
// again. A tag record carries the line address or the set index in the low bits, registers
// document, "Error record queue").
//
// Each case takes a line L that is not in the cache, of a random bank B and of a set S of its
// own, and a way K: with PART_WAYS0 = way K alone, L is allocated into way K. INJ_CTRL ARM with
// TAG 1, BANK B, BITPOS below 20 (a tag bit of the entry in every configuration), AT_SETWAY 0,
// or 1 with INJ_SETWAY = (S, K); the carrier is a full-line write of L (allocated without a
// refill) or a read of L that misses; INJ_STATUS.DONE and IRQ_STATUS.INJ_DONE must then be set.
// PART_WAYS0 gets every way back and the error is looked for by a whole-line read of L or by a
// scrub pass (SCRUB_INTERVAL 1).
// - Single-bit: exactly one record of kind 0 with bank B and way K (source access or fill, or
//   scrub on a scrub pass) and IRQ_STATUS.ERR_CORR; L reads OKAY with its data (scoreboard); a
//   second read queues nothing (the entry was corrected in place).
// - Double-bit, carrier a read miss (L is clean, so its data is memory's either way): one or two
//   records of kind 7 with bank B and way K and IRQ_STATUS.ERR_UNCORR; L reads OKAY (refilled).
//   The refill takes the lowest invalid way of the set (bank document, "Replacement": a way
//   with an uncorrectable tag error counts as invalid), way 0 of the set that holds nothing
//   else: with K = 0 the way is written again and a second read queues nothing; otherwise the
//   second read (a hit in way 0) is a lookup of the set and queues one more kind 7 record of
//   way K.
// - Double-bit, carrier a full-line write: L was dirty in the way in error, so its data may be
//   lost: the model lets each byte read the written value or memory's; records as above.
class axl_test_inj_tag_miss extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h02a0_0000;
  localparam bit [11:0] RegScrubInterval = 12'h014;
  localparam bit [31:0] CtrlScrub = 32'h2;  // CTRL.SCRUB_ENABLE
  localparam int unsigned IrqErrCorr = 0;
  localparam int unsigned IrqInjDone = 7;
  localparam bit [2:0] KindTagCorr = 3'(axl_pkg::AXL_ERR_TAG_CORR);
  localparam bit [2:0] KindTagLost = 3'(axl_pkg::AXL_ERR_TAG_LOST);
  localparam bit [7:0] SrcAccessFill = 8'h05;  // sources 0 (access) and 2 (fill)
  localparam bit [7:0] SrcAny = 8'h07;  // and 1 (scrub)

  typedef struct {
    bit carrier_write;  // full-line write of L, else a read of L that misses
    bit at_setway;
    bit dbl;
    bit by_scrub;  // the error is looked for by a scrub pass before the read
  } case_t;

  int unsigned next_set;
  int port;
  longint pass_cycles;  // upper bound of one scrub pass over a bank at SCRUB_INTERVAL 1

  function new(axl_env_cfg cfg);
    super.new("inj_tag_miss", cfg);
    // No prefetch may write a tag of the bank before the line under test.
    axuser = user_no_prefetch();
    port   = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 14;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  // `a` when `c`, else `b` (a string, not a packed value padded to the longer literal).
  function string str_of(bit c, string a, string b);
    return c ? a : b;
  endfunction

  task check_irq(int unsigned bitpos, string what);
    bit [31:0] d;
    reg_rd(RegIrqStatus, d);
    if (!d[bitpos]) fail($sformatf("%s: IRQ_STATUS %h: bit %0d not set", what, d, bitpos));
    reg_wr(RegIrqStatus, 32'(1) << bitpos);
  endtask

  // Runs the scrubber until a record of `kind` for bank `bank` and way `way` has been read
  // (every record read stays in `recs`), for at most two passes.
  task scrub_until(bit [2:0] kind, int unsigned bank, int unsigned way, string what);
    longint t0;
    bit found;
    recs.delete();
    reg_wr(RegScrubInterval, 32'd1);
    reg_wr(RegCtrl, CtrlScrub);
    t0 = ctrl.cycle;
    found = 1'b0;
    while (!found && ctrl.cycle - t0 < 2 * pass_cycles) begin
      ctrl.wait_cycles(500);
      err_drain();
      foreach (recs[i]) begin
        if (recs[i].kind == kind && int'(recs[i].bank) == int'(bank) &&
            int'(recs[i].way) == int'(way)) begin
          found = 1'b1;
        end
      end
    end
    reg_wr(RegCtrl, 32'd0);
    if (found) note($sformatf("%s: record found after %0d cycles", what, ctrl.cycle - t0));
    else note($sformatf("%s: no record in %0d cycles of scrubbing", what, ctrl.cycle - t0));
    ctrl.wait_cycles(64);
    err_drain();
  endtask

  task run_case(case_t c);
    bit [33:0] q[$];
    bit [33:0] l;
    axl_axi_txn t;
    axl_ref_map m;
    int unsigned bank;
    int unsigned set;
    int unsigned way;
    int unsigned bitpos;
    int p;
    string what;
    m   = env.ref_mem.map;
    set = next_set % m.sets;
    next_set++;
    bank = $urandom_range(cfg.num_banks - 1, 0);
    way = $urandom_range(cfg.num_ways - 1, 0);
    bitpos = c.dbl ? $urandom_range(18, 0) : $urandom_range(19, 0);
    lines_of_set(Base + 34'($urandom_range(255, 0)) * m.set_stride(), bank, set, 1, q);
    l = q[0];
    port = (port + 1) % int'(cfg.num_ports);
    p = port;
    what = $sformatf(
        "%s tag bit %0d, AT_SETWAY %0d, %s of line %h (bank %0d set %0d way %0d), found by %s",
        str_of(
            c.dbl, "double", "single"
        ),
        bitpos,
        c.at_setway,
        str_of(
            c.carrier_write, "full-line write", "read miss"
        ),
        l,
        bank,
        set,
        way,
        str_of(
            c.by_scrub, "a scrub pass", "a read"
        )
    );
    note(what);
    env.wait_quiet();
    ctrl.wait_cycles(200);
    expect_no_recs({what, ": before the injection"});
    reg_wr(RegIrqStatus, 32'hFF);
    reg_wr(RegPartWays0, 32'(16'(1) << way));
    wait_drain();
    inj_arm(bank, 0, bitpos, c.dbl, c.at_setway, set, way, 1'b1);
    if (c.carrier_write) begin
      write_bytes(p, l, 0, 64);
    end else begin
      t = gen.line_read(p, l, 6'd3);
      t.user = axuser;
      do_txn(t);
    end
    inj_wait();
    check_irq(IrqInjDone, {what, ": IRQ_STATUS.INJ_DONE"});
    reg_wr(RegPartWays0, {16'd0, all_ways()});
    wait_drain();
    // A dirty line in a way whose tag is uncorrectable is lost (bank document, "Errors").
    if (c.dbl && c.carrier_write) begin
      env.wait_quiet();
      model_reload(l, l);
    end
    if (c.by_scrub) begin
      scrub_until(c.dbl ? KindTagLost : KindTagCorr, bank, way, what);
      read_expect(p, l, 8'h00, {what, ": read after the scrub pass"});
      ctrl.wait_cycles(64);
      err_drain();
    end else begin
      read_expect(p, l, 8'h00, {what, ": read"});
      ctrl.wait_cycles(64);
      recs.delete();
      err_drain();
    end
    if (c.dbl) begin
      check_recs({what, ": records"}, KindTagLost, c.by_scrub ? SrcAny : SrcAccessFill, bank, l,
                 set, -1, int'(way), 1, 2);
      check_irq(IrqErrUncorr, {what, ": IRQ_STATUS.ERR_UNCORR"});
    end else begin
      check_recs({what, ": records"}, KindTagCorr, c.by_scrub ? SrcAny : SrcAccessFill, bank, l,
                 set, -1, int'(way), 1, 1);
      check_irq(IrqErrCorr, {what, ": IRQ_STATUS.ERR_CORR"});
    end
    read_expect(p, l, 8'h00, {what, ": second read"});
    if (c.dbl && way != 0) begin
      expect_recs({what, ": second read, way still in error"}, KindTagLost, SrcAccessFill, bank, l,
                  set, -1, int'(way), 1, 1);
    end else begin
      expect_no_recs({what, ": second read"});
    end
  endtask

  virtual task body();
    case_t cs[$];
    apb_start();
    reg_wr(RegCtrl, 32'd0);
    pass_cycles = longint'(4 * env.ref_mem.map.sets * cfg.num_ways * 2 + 2000);
    next_set = $urandom_range(env.ref_mem.map.sets - 1, 0);
    cs.push_back('{carrier_write: 1'b1, at_setway: 1'b0, dbl: 1'b0, by_scrub: 1'b0});
    cs.push_back('{carrier_write: 1'b1, at_setway: 1'b1, dbl: 1'b0, by_scrub: 1'b0});
    cs.push_back('{carrier_write: 1'b0, at_setway: 1'b0, dbl: 1'b0, by_scrub: 1'b0});
    cs.push_back('{carrier_write: 1'b0, at_setway: 1'b1, dbl: 1'b0, by_scrub: 1'b0});
    cs.push_back('{carrier_write: 1'b1, at_setway: 1'b0, dbl: 1'b0, by_scrub: 1'b1});
    cs.push_back('{carrier_write: 1'b0, at_setway: 1'b1, dbl: 1'b0, by_scrub: 1'b1});
    cs.push_back('{carrier_write: 1'b0, at_setway: 1'b0, dbl: 1'b1, by_scrub: 1'b0});
    cs.push_back('{carrier_write: 1'b0, at_setway: 1'b1, dbl: 1'b1, by_scrub: 1'b0});
    cs.push_back('{carrier_write: 1'b1, at_setway: 1'b1, dbl: 1'b1, by_scrub: 1'b0});
    foreach (cs[i]) run_case(cs[i]);
  endtask

endclass
