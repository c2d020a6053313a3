// reg_fields: every read-write field of the register map written with values that differ from
// its neighbours' and read back (registers document, "Register map" and "Access rules and
// errors"), so that a field read from, or written into, the bits of another field, or of the
// same field of a neighbouring register, shows. The map, its reset values and write masks are
// those of reg_map (typed from the document, computed from the configuration).
//
// 1. Plain read-write registers: a walking one and then a walking zero over the bits of the
//    write mask; each write is read back through the mask, and the register is restored.
// 2. Registers with value rules (written only with legal values): PF_CTRL and PF_DEPTH with two
//    settings whose fields all differ from their neighbours; MNT_SETWAY, INJ_SETWAY and INJ_CTRL
//    (ARM = 0) with a walking one in each field, within the configuration's limits, the other
//    fields zero; MNT_PART with each partition number; MNT_CMD (GO = 0) with four OP and SCOPE
//    pairs that differ.
// 3. Way masks: every PART_WAYSn is given a different single way at once (rotating through the
//    ways), and all of them are read back after each round; then each way in turn goes to
//    SPM_WAYS alone, after every partition gave it up, and is read back.
// Every register is back at its reset value at the end.
class axl_test_reg_fields extends axl_test_reg_map;

  int n_written;

  function new(axl_env_cfg cfg);
    super.new(cfg);
    name = "reg_fields";
    n_written = 0;
  endfunction

  // Rule registers (wmask 0 in the map) get their own step.
  task wr_rd(bit [11:0] off, bit [31:0] v, bit [31:0] exp, string what);
    wr_ok(off, v, what);
    rd_expect(off, exp, what);
    n_written++;
  endtask

  task step_walk();
    bit [31:0] m;
    bit [31:0] v;
    foreach (regs[i]) begin
      if (regs[i].ro || regs[i].wmask == 0) continue;
      m = regs[i].wmask;
      for (int b = 0; b < 32; b++) begin
        if (!m[b]) continue;
        v = 32'(1) << b;
        wr_rd(regs[i].off, v, v, $sformatf("%s walking one, bit %0d", regs[i].name, b));
      end
      for (int b = 0; b < 32; b++) begin
        if (!m[b]) continue;
        v = ~(32'(1) << b);
        // SCRUB_INTERVAL = 0 is refused; every walking zero keeps other bits set.
        wr_rd(regs[i].off, v & m, v & m, $sformatf("%s walking zero, bit %0d", regs[i].name, b));
      end
      wr_rd(regs[i].off, regs[i].rst, regs[i].rst, {regs[i].name, " restored"});
    end
  endtask

  task step_rules();
    bit [31:0] v;
    bit [31:0] pm;
    int unsigned nb;
    int unsigned nw;
    int unsigned r1;
    nb = cfg.num_banks;
    nw = cfg.num_ways;
    pm = 32'((64'(1) << cfg.num_parts) - 1);
    // PF_CTRL: {MSHR_RESERVE [20:16], STREAMS [12:8], partition enables [7:0]}.
    r1 = (cfg.num_mshr > 1) ? 1 : 0;
    v  = (32'(cfg.num_mshr - 1) << 16) | (32'd1 << 8) | (32'hAA & pm);
    wr_rd(12'h030, v | 32'hAA, v, "PF_CTRL reserve NumMshr-1, one stream, partitions 0xAA");
    v = (32'(r1) << 16) | (32'(cfg.num_streams) << 8) | (32'h55 & pm);
    wr_rd(12'h030, v | 32'h55, v, "PF_CTRL reserve 1, NumStreams streams, partitions 0x55");
    // PF_DEPTH: {BUDGET [14:8], MAX_DEPTH [6:0]}.
    wr_rd(12'h034, (32'(cfg.pf_budget) << 8) | 32'd1, (32'(cfg.pf_budget) << 8) | 32'd1,
          "PF_DEPTH budget PfBudget, depth 1");
    wr_rd(12'h034, (32'd1 << 8) | 32'(cfg.pf_budget), (32'd1 << 8) | 32'(cfg.pf_budget),
          "PF_DEPTH budget 1, depth PfBudget");
    // MNT_SETWAY: {SET [23:8], BANK [5:4], WAY [3:0]}; INJ_SETWAY: {SET [23:8], WAY [3:0]}.
    for (int b = 0; b < 16; b++) begin
      if ((32'(1) << b) >= sets) break;
      wr_rd(12'h094, 32'(1) << (8 + b), 32'(1) << (8 + b), $sformatf("MNT_SETWAY set bit %0d", b));
      wr_rd(12'h144, 32'(1) << (8 + b), 32'(1) << (8 + b), $sformatf("INJ_SETWAY set bit %0d", b));
    end
    for (int b = 0; b < 2; b++) begin
      if ((32'(1) << b) >= nb) break;
      wr_rd(12'h094, 32'(1) << (4 + b), 32'(1) << (4 + b), $sformatf("MNT_SETWAY bank bit %0d", b));
    end
    for (int b = 0; b < 4; b++) begin
      if ((32'(1) << b) >= nw) break;
      wr_rd(12'h094, 32'(1) << b, 32'(1) << b, $sformatf("MNT_SETWAY way bit %0d", b));
      wr_rd(12'h144, 32'(1) << b, 32'(1) << b, $sformatf("INJ_SETWAY way bit %0d", b));
    end
    v = (32'(sets - 1) << 8) | (32'(nb - 1) << 4) | 32'(nw > 1 ? 1 : 0);
    wr_rd(12'h094, v, v, "MNT_SETWAY last set, last bank, way 1");
    wr_rd(12'h094, 0, 0, "MNT_SETWAY restored");
    wr_rd(12'h144, 0, 0, "INJ_SETWAY restored");
    for (int n = 0; n < int'(cfg.num_parts); n++) begin
      wr_rd(12'h098, 32'(n), 32'(n), $sformatf("MNT_PART %0d", n));
    end
    wr_rd(12'h098, 0, 0, "MNT_PART restored");
    // INJ_CTRL without ARM: {BITPOS [22:16], WORD [10:8], BANK [5:4], SETWAY [2], DBL [1]}.
    for (int b = 0; b < 7; b++) begin
      wr_rd(12'h140, 32'(1) << (16 + b), 32'(1) << (16 + b), $sformatf("INJ_CTRL bitpos bit %0d", b
            ));
    end
    for (int b = 0; b < 3; b++) begin
      wr_rd(12'h140, 32'(1) << (8 + b), 32'(1) << (8 + b), $sformatf("INJ_CTRL word bit %0d", b));
    end
    for (int b = 0; b < 2; b++) begin
      if ((32'(1) << b) >= nb) break;
      wr_rd(12'h140, 32'(1) << (4 + b), 32'(1) << (4 + b), $sformatf("INJ_CTRL bank bit %0d", b));
    end
    wr_rd(12'h140, 32'h4, 32'h4, "INJ_CTRL SETWAY");
    wr_rd(12'h140, 32'h2, 32'h2, "INJ_CTRL DBL");
    wr_rd(12'h140, 0, 0, "INJ_CTRL restored");
    rd_expect(12'h148, 32'h0, "INJ_STATUS after INJ_CTRL writes without ARM");
    // MNT_CMD without GO: {SCOPE [4:2], OP [1:0]}, OP 3 and SCOPE 6, 7 are refused.
    wr_rd(12'h080, (32'd2 << 2) | 32'd1, (32'd2 << 2) | 32'd1, "MNT_CMD scope 2, op 1");
    wr_rd(12'h080, (32'd1 << 2) | 32'd2, (32'd1 << 2) | 32'd2, "MNT_CMD scope 1, op 2");
    wr_rd(12'h080, (32'd4 << 2) | 32'd1, (32'd4 << 2) | 32'd1, "MNT_CMD scope 4, op 1");
    wr_rd(12'h080, (32'd5 << 2) | 32'd2, (32'd5 << 2) | 32'd2, "MNT_CMD scope 5, op 2");
    wr_rd(12'h080, 0, 0, "MNT_CMD restored");
    // PF_CTRL and PF_DEPTH back to their reset values.
    foreach (regs[i]) begin
      if (regs[i].name == "PF_CTRL" || regs[i].name == "PF_DEPTH") begin
        wr_rd(regs[i].off, regs[i].rst, regs[i].rst, {regs[i].name, " restored"});
      end
    end
  endtask

  task step_ways();
    bit [31:0] ways;
    int unsigned np;
    int unsigned nw;
    ways = 32'((64'(1) << cfg.num_ways) - 1);
    np   = cfg.num_parts;
    nw   = cfg.num_ways;
    // Each partition a different single way (when there are more partitions than ways, some
    // share one: a partition's way differs from its neighbours' in the map all the same).
    for (int r = 0; r < int'(nw); r++) begin
      for (int n = 0; n < int'(np); n++) begin
        wr_ok(12'h040 + 12'(4 * n), 32'(1) << ((r + n) % nw), $sformatf("PART_WAYS%0d", n));
        wait_drain();
      end
      for (int n = 0; n < int'(np); n++) begin
        rd_expect(12'h040 + 12'(4 * n), 32'(1) << ((r + n) % nw), $sformatf(
                  "PART_WAYS%0d in round %0d", n, r));
        n_written++;
      end
    end
    for (int n = 0; n < int'(np); n++) begin
      wr_ok(12'h040 + 12'(4 * n), ways, $sformatf("PART_WAYS%0d", n));
      wait_drain();
    end
    // Each way alone to the scratchpad.
    for (int w = 0; w < int'(nw); w++) begin
      for (int n = 0; n < int'(np); n++) begin
        wr_ok(12'h040 + 12'(4 * n), ways & ~(32'(1) << w), $sformatf("PART_WAYS%0d", n));
        wait_drain();
      end
      wr_ok(12'h024, 32'(1) << w, "SPM_WAYS");
      wait_drain();
      rd_expect(12'h024, 32'(1) << w, $sformatf("SPM_WAYS way %0d", w));
      for (int n = 0; n < int'(np); n++) begin
        rd_expect(12'h040 + 12'(4 * n), ways & ~(32'(1) << w), $sformatf(
                  "PART_WAYS%0d beside SPM_WAYS way %0d", n, w));
      end
      n_written++;
      wr_ok(12'h024, 32'h0, "SPM_WAYS");
      wait_drain();
    end
    for (int n = 0; n < int'(np); n++) begin
      wr_ok(12'h040 + 12'(4 * n), ways, $sformatf("PART_WAYS%0d restored", n));
      wait_drain();
    end
  endtask

  virtual task body();
    sets = cfg.cache_bytes / (64 * cfg.num_banks * cfg.num_ways);
    build_map();
    apb_start();
    step_walk();
    step_rules();
    step_ways();
    note($sformatf("%0d field values written and read back", n_written));
    wr_ok(12'h100, 32'hFF, "IRQ_STATUS clear");
    foreach (regs[i]) begin
      if (regs[i].name == "MNT_STATUS" || regs[i].name == "MNT_RESULT") continue;
      // The counters counted while PMU_CTRL.ENABLE was walked.
      if (regs[i].name.len() > 8 && regs[i].name.substr(4, 7) == "_CNT") continue;
      rd_expect(regs[i].off, regs[i].rst, {regs[i].name, " at the end"});
    end
  endtask

endclass
