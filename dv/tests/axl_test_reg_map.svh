// reg_map: every register of the map over APB at the top level (registers document, "Access
// rules and errors", "Register map"; the register tables are generated from the SystemRDL
// description), with no traffic on the cache ports. The expected values below are typed from
// that document and computed from the configuration, never read from the design.
//
// 1. Reset values: every register of the map reads its reset value (configuration-dependent
//    ones by their rule), reserved bits zero, without PSLVERR.
// 2. Offsets not in the map: every word offset of the 4 KiB window that is not a register
//    answers PSLVERR with PRDATA = 0 on a read and PSLVERR on a write; a read and a write with
//    PADDR[1:0] not zero answer PSLVERR.
// 3. Read-only registers (ID to CONFIG1, MNT_STATUS, ERR_ADDR_*, ERR_MISC, PMUn_CNT_*,
//    PMU_OCCn): a write answers PSLVERR and changes nothing.
// 4. Read-write fields: all ones then a second pattern written and read back through the
//    field masks (fields the configuration does not have read zero), PSTRB byte selection on
//    one register, write-only fields (MNT_CMD.GO, INJ_CTRL.ARM, PMU_CTRL.RESET) read zero,
//    write-one-to-clear and write-clears registers stay zero; every register is restored to its
//    reset value.
// 5. The PSLVERR rules of writes with values: SCRUB_INTERVAL 0, PF_CTRL and PF_DEPTH limits,
//    PART_WAYSn zero or overlapping SPM_WAYS, SPM_WAYS overlapping a partition, MNT_CMD reserved
//    OP and SCOPE and an empty way mask, MNT_SETWAY, MNT_PART, INJ_SETWAY beyond the
//    configuration, INJ_CTRL with ARM beyond the bank count or the bit range; a failing write
//    changes nothing (checked by reading the register again).
class axl_test_reg_map extends axl_test_feat_base;

  typedef struct {
    bit [11:0] off;
    bit [31:0] rst;    // reset value
    bit [31:0] wmask;  // bits that a write sets (RW fields present in the configuration)
    bit        ro;     // no writable field: a write answers PSLVERR
    string     name;
  } reg_t;

  reg_t regs[$];
  int unsigned sets;

  function new(axl_env_cfg cfg);
    super.new("reg_map", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 0;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  function int unsigned log2(int unsigned v);
    int unsigned n;
    n = 0;
    while ((32'(1) << n) < v) n++;
    return n;
  endfunction

  function void add(bit [11:0] off, bit [31:0] rst, bit [31:0] wmask, bit ro, string name);
    reg_t r;
    r.off = off;
    r.rst = rst;
    r.wmask = wmask;
    r.ro = ro;
    r.name = name;
    regs.push_back(r);
  endfunction

  // The map of the registers document for this configuration. wmask holds the RW fields only
  // (W1C, WC and WO fields read back zero or their status).
  function void build_map();
    bit [31:0] ways;
    bit [31:0] pw;
    bit [31:0] pwm;
    bit [39:0] spm_base;
    int unsigned np;
    ways = 32'((64'(1) << cfg.num_ways) - 1);
    np   = cfg.num_ports;
    pw   = 0;
    pwm  = 0;
    for (int p = 0; p < 4; p++) begin
      if (p < int'(np)) begin
        pw |= 32'(1) << (4 * p);
        pwm |= 32'hF << (4 * p);
      end
    end
    spm_base = 40'(64'(1) << 40) - 40'(cfg.cache_bytes);
    add(12'h000, 32'h4158_4C32, 0, 1, "ID");
    add(12'h004, 32'h0001_0000, 0, 1, "VERSION");
    add(12'h008, (32'(log2(cfg.cache_bytes / 1024)) << 24) | (32'(log2(sets
        )) << 20) | (32'(cfg.num_parts) << 16) | (32'(cfg.num_ways) << 8) |
            (32'(cfg.num_banks) << 4) | 32'(np),
        0, 1, "CONFIG0");
    add(12'h00C,
        (32'(cfg.mem_data_w == 128) << 28) | (32'(cfg.port_data_w == 128) << 26) |
        (32'(cfg.num_mem_ports) << 24) | (32'(cfg.pf_budget) << 17) |
        (32'(cfg.num_streams) << 12) | (32'(cfg.num_wb) << 8) | 32'(cfg.num_mshr),
        0, 1, "CONFIG1");
    add(12'h010, 32'h1, 32'h3, 0, "CTRL");
    add(12'h014, 32'h400, 32'hFFFF, 0, "SCRUB_INTERVAL");
    add(12'h018, (cfg.num_banks > 1) ? 32'h5555_5555 : 32'h0,
        (cfg.num_banks > 1) ? 32'hFFFF_FFFF : 32'h0, 0, "HASH_MASK0");
    add(12'h01C, (cfg.num_banks > 2) ? 32'hAAAA_AAAA : 32'h0,
        (cfg.num_banks > 2) ? 32'hFFFF_FFFF : 32'h0, 0, "HASH_MASK1");
    add(12'h020, pw, pwm, 0, "PORT_WEIGHT");
    add(12'h024, 0, 0, 0, "SPM_WAYS");  // written under its rules in step 5
    // Bits below log2(CacheBytes) read 0 (register description of SPM_BASE_LO).
    add(12'h028, spm_base[31:0], ~(cfg.cache_bytes - 1), 0, "SPM_BASE_LO");
    add(12'h02C, {24'd0, spm_base[39:32]}, 32'hFF, 0, "SPM_BASE_HI");
    add(12'h030,
        (32'(((cfg.num_mshr / 16) > 0) ? cfg.num_mshr / 16 : 1) << 16) |
        (32'(cfg.num_streams) << 8) | 32'((64'(1) << cfg.num_parts) - 1),
        0, 0, "PF_CTRL");
    add(12'h034, (32'(cfg.pf_budget) << 8) | 32'(cfg.pf_budget), 0, 0, "PF_DEPTH");
    add(12'h038, 0, 32'h7F, 0, "WB_ATTR");
    for (int n = 0; n < 8; n++) begin
      add(12'h040 + 12'(4 * n), (n < int'(cfg.num_parts)) ? ways : 0, 0, 0, $sformatf(
          "PART_WAYS%0d", n));
    end
    // PORT_USERn: PART [2:0], HINT [4:3], EN [31]; zero for ports at or above NumPorts.
    for (int n = 0; n < 4; n++) begin
      add(12'h060 + 12'(4 * n), 0, (n < int'(np)) ? 32'h8000_001F : 32'h0, 0, $sformatf(
          "PORT_USER%0d", n));
    end
    add(12'h080, 0, 0, 0, "MNT_CMD");  // OP = 3 and SCOPE 6, 7 fail: step 4 and 5
    add(12'h084, 0, 32'hFFFF_FFC0, 0, "MNT_ADDR_LO");
    add(12'h088, 0, 32'hFF, 0, "MNT_ADDR_HI");
    add(12'h08C, 0, 32'hFFFF_FFC0, 0, "MNT_ADDR_END_LO");
    add(12'h090, 0, 32'hFF, 0, "MNT_ADDR_END_HI");
    add(12'h094, 0, 0, 0, "MNT_SETWAY");  // limits: step 5
    add(12'h098, 0, 0, 0, "MNT_PART");
    add(12'h09C, 0, 0, 1, "MNT_STATUS");
    add(12'h0A0, 0, ways & 32'hFFFF, 0, "MNT_WAYS");
    add(12'h0A4, 0, 0, 0, "MNT_RESULT");
    add(12'h0C0, 0, 0, 0, "ERR_STATUS");
    add(12'h0C4, 0, 0, 1, "ERR_ADDR_LO");
    add(12'h0C8, 0, 0, 1, "ERR_ADDR_HI");
    add(12'h0CC, 0, 0, 1, "ERR_MISC");
    add(12'h0D0, 0, 0, 0, "ERR_LOST");
    add(12'h0D4, 0, 32'hFFFF, 0, "ERR_CE_THRESH");
    for (int n = 0; n < 4; n++) add(12'h0E0 + 12'(4 * n), 0, 0, 0, $sformatf("ERR_CE_COUNT%0d", n));
    add(12'h100, 0, 0, 0, "IRQ_STATUS");
    add(12'h104, 0, 32'hFF, 0, "IRQ_ENABLE");
    add(12'h140, 0, 0, 0, "INJ_CTRL");  // fields: step 4 with ARM = 0
    add(12'h144, 0, 0, 0, "INJ_SETWAY");
    add(12'h148, 0, 0, 0, "INJ_STATUS");
    add(12'h200, 0, 32'h1, 0, "PMU_CTRL");
    add(12'h204, 0, 0, 0, "PMU_OVF");
    for (int n = 0; n < 8; n++) begin
      add(12'h280 + 12'(16 * n), 32'h00FF_3F00, 32'h00FF_3F1F, 0, $sformatf("PMU%0d_EVTSEL", n));
      add(12'h284 + 12'(16 * n), 0, 0, 1, $sformatf("PMU%0d_CNT_LO", n));
      add(12'h288 + 12'(16 * n), 0, 0, 1, $sformatf("PMU%0d_CNT_HI", n));
    end
    for (int n = 0; n < 8; n++) add(12'h300 + 12'(4 * n), 0, 0, 1, $sformatf("PMU_OCC%0d", n));
  endfunction

  // Registers whose writable fields are write-one-to-clear or write-clears only.
  function bit is_clear_reg(string n);
    string c[$];
    c = '{
        "ERR_STATUS",
        "ERR_LOST",
        "IRQ_STATUS",
        "PMU_OVF",
        "INJ_STATUS",
        "MNT_RESULT",
        "ERR_CE_COUNT0",
        "ERR_CE_COUNT1",
        "ERR_CE_COUNT2",
        "ERR_CE_COUNT3"
    };
    foreach (c[i]) if (c[i] == n) return 1'b1;
    return 1'b0;
  endfunction

  function bit in_map(bit [11:0] off);
    foreach (regs[i]) if (regs[i].off == off) return 1'b1;
    return 1'b0;
  endfunction

  task rd_expect(bit [11:0] off, bit [31:0] exp, string what);
    bit [31:0] d;
    bit err;
    apb.read(off, d, err);
    if (err) fail($sformatf("%s: read of %h answered PSLVERR", what, off));
    else if (d != exp) fail($sformatf("%s: %h reads %h, expected %h", what, off, d, exp));
  endtask

  task rd_fail(bit [11:0] off, string what);
    bit [31:0] d;
    bit err;
    apb.read(off, d, err);
    if (!err) fail($sformatf("%s: read of %h without PSLVERR", what, off));
    if (d != 0) fail($sformatf("%s: failing read of %h returned PRDATA %h", what, off, d));
  endtask

  // A write that must fail (PSLVERR) and leave the register at `keep`.
  task wr_fail(bit [11:0] off, bit [31:0] data, bit [31:0] keep, string what);
    bit err;
    apb.write(off, data, err);
    if (!err) fail($sformatf("%s: write %h = %h without PSLVERR", what, off, data));
    rd_expect(off, keep, {what, " (after the failing write)"});
  endtask

  task wr_ok(bit [11:0] off, bit [31:0] data, string what, bit [3:0] strb = 4'hF);
    bit err;
    apb.write_strb(off, data, strb, err);
    if (err)
      fail($sformatf("%s: write %h = %h (strobes %h) answered PSLVERR", what, off, data, strb));
  endtask

  task step_reset();
    foreach (regs[i]) rd_expect(regs[i].off, regs[i].rst, {regs[i].name, " reset value"});
  endtask

  task step_unmapped();
    bit err;
    int n;
    n = 0;
    for (int w = 0; w < 1024; w++) begin
      bit [11:0] off;
      off = 12'(4 * w);
      if (in_map(off)) continue;
      rd_fail(off, "offset not in the map");
      apb.write(off, 32'hFFFF_FFFF, err);
      if (!err) fail($sformatf("write of offset %h, not in the map, without PSLVERR", off));
      n++;
    end
    note($sformatf("%0d offsets not in the map answered PSLVERR", n));
    rd_fail(12'h002, "PADDR[1:0] not zero");
    rd_fail(12'h281, "PADDR[1:0] not zero");
    apb.write(12'h013, 32'h0, err);
    if (!err) fail("write with PADDR[1:0] not zero without PSLVERR");
    rd_expect(12'h010, 32'h1, "CTRL after a misaligned write");
  endtask

  task step_ro();
    foreach (regs[i]) begin
      if (regs[i].ro)
        wr_fail(regs[i].off, ~regs[i].rst, regs[i].rst, {regs[i].name, " is read-only"});
    end
  endtask

  task step_rw();
    foreach (regs[i]) begin
      if (regs[i].ro || regs[i].wmask == 0) continue;
      wr_ok(regs[i].off, 32'hFFFF_FFFF, regs[i].name);
      rd_expect(regs[i].off, regs[i].wmask, {regs[i].name, " after all ones"});
      wr_ok(regs[i].off, 32'hA5C3_5A3C, regs[i].name);
      rd_expect(regs[i].off, 32'hA5C3_5A3C & regs[i].wmask, {regs[i].name, " after a pattern"});
      wr_ok(regs[i].off, regs[i].rst, regs[i].name);
      rd_expect(regs[i].off, regs[i].rst, {regs[i].name, " restored"});
    end
    // PSTRB: only byte 1 of ERR_CE_THRESH is written.
    wr_ok(12'h0D4, 32'h1234_5678, "ERR_CE_THRESH byte 1", 4'b0010);
    rd_expect(12'h0D4, 32'h0000_5600, "ERR_CE_THRESH after a write of byte 1");
    wr_ok(12'h0D4, 32'h0, "ERR_CE_THRESH");
    // Write-one-to-clear and write-clears registers with nothing pending stay zero.
    foreach (regs[i]) begin
      if (is_clear_reg(regs[i].name)) begin
        wr_ok(regs[i].off, 32'hFFFF_FFFF, regs[i].name);
        rd_expect(regs[i].off, 32'h0, {regs[i].name, " after writing ones"});
      end
    end
    // Write-only fields read zero: MNT_CMD with GO = 0 keeps OP and SCOPE only.
    wr_ok(12'h080, 32'h0000_0009, "MNT_CMD without GO");
    rd_expect(12'h080, 32'h0000_0009, "MNT_CMD OP and SCOPE");
    wr_ok(12'h080, 32'h0, "MNT_CMD");
    // PMU_CTRL.RESET reads zero; ENABLE is kept.
    wr_ok(12'h200, 32'h3, "PMU_CTRL");
    rd_expect(12'h200, 32'h1, "PMU_CTRL ENABLE with RESET written");
    wr_ok(12'h200, 32'h0, "PMU_CTRL");
    // INJ_CTRL without ARM: every field of the configuration reads back.
    begin
      bit [31:0] v;
      v = (32'd71 << 16) | (32'd7 << 8) | (32'(cfg.num_banks - 1) << 4) | 32'h7;
      wr_ok(12'h140, v, "INJ_CTRL without ARM");
      rd_expect(12'h140, v, "INJ_CTRL fields");
      rd_expect(12'h148, 32'h0, "INJ_STATUS without ARM");
      wr_ok(12'h140, 32'h0, "INJ_CTRL");
    end
    // MNT_SETWAY, MNT_PART and INJ_SETWAY at the configuration's largest values.
    begin
      bit [31:0] sw;
      sw = (32'(sets - 1) << 8) | (32'(cfg.num_banks - 1) << 4) | 32'(cfg.num_ways - 1);
      wr_ok(12'h094, sw, "MNT_SETWAY");
      rd_expect(12'h094, sw, "MNT_SETWAY largest set, bank and way");
      wr_ok(12'h094, 32'h0, "MNT_SETWAY");
      wr_ok(12'h098, 32'(cfg.num_parts - 1), "MNT_PART");
      rd_expect(12'h098, 32'(cfg.num_parts - 1), "MNT_PART largest partition");
      wr_ok(12'h098, 32'h0, "MNT_PART");
      sw = (32'(sets - 1) << 8) | 32'(cfg.num_ways - 1);
      wr_ok(12'h144, sw, "INJ_SETWAY");
      rd_expect(12'h144, sw, "INJ_SETWAY largest set and way");
      wr_ok(12'h144, 32'h0, "INJ_SETWAY");
    end
    // PF_CTRL and PF_DEPTH at legal values other than the reset.
    wr_ok(12'h030, (32'd0 << 16) | (32'd1 << 8) | 32'hFF, "PF_CTRL");
    rd_expect(12'h030, (32'd1 << 8) | 32'((64'(1) << cfg.num_parts) - 1),
              "PF_CTRL one stream, no reserve, partition bits of the configuration");
    wr_ok(12'h034, 32'h0101, "PF_DEPTH");
    rd_expect(12'h034, 32'h0101, "PF_DEPTH depth 1, budget 1");
  endtask

  task step_pslverr();
    bit [31:0] pfc;
    bit [31:0] pfd;
    bit [31:0] ways;
    ways = 32'((64'(1) << cfg.num_ways) - 1);
    pfc = (32'(((cfg.num_mshr / 16) > 0) ? cfg.num_mshr / 16 : 1) << 16) |
        (32'(cfg.num_streams) << 8) | 32'((64'(1) << cfg.num_parts) - 1);
    pfd = (32'(cfg.pf_budget) << 8) | 32'(cfg.pf_budget);
    wr_ok(12'h030, pfc, "PF_CTRL reset value");
    wr_ok(12'h034, pfd, "PF_DEPTH reset value");
    wr_fail(12'h014, 32'h0, 32'h400, "SCRUB_INTERVAL = 0");
    wr_fail(12'h030, pfc & ~32'h1F00, pfc, "PF_CTRL.STREAMS = 0");
    if (cfg.num_streams < 31) begin
      wr_fail(12'h030, (pfc & ~32'h1F00) | (32'(cfg.num_streams + 1) << 8), pfc,
              "PF_CTRL.STREAMS above NumStreams");
    end
    wr_fail(12'h030, (pfc & ~32'h1F_0000) | (32'(cfg.num_mshr) << 16), pfc,
            "PF_CTRL.MSHR_RESERVE = NumMshr");
    wr_fail(12'h034, pfd & ~32'h7F, pfd, "PF_DEPTH.MAX_DEPTH = 0");
    wr_fail(12'h034, pfd & ~32'h7F00, pfd, "PF_DEPTH.BUDGET = 0");
    if (cfg.pf_budget < 127) begin
      wr_fail(12'h034, (pfd & ~32'h7F) | 32'(cfg.pf_budget + 1), pfd,
              "PF_DEPTH.MAX_DEPTH above PfBudget");
      wr_fail(12'h034, (pfd & ~32'h7F00) | (32'(cfg.pf_budget + 1) << 8), pfd,
              "PF_DEPTH.BUDGET above PfBudget");
    end
    // Way masks: a partition may not be empty; SPM_WAYS may not share a way with a partition.
    wr_fail(12'h040, 32'h0, ways, "PART_WAYS0 = 0");
    wr_fail(12'h040, ~ways & 32'hFFFF, ways, "PART_WAYS0 with ways of the configuration zero");
    wr_fail(12'h024, 32'h1, 32'h0, "SPM_WAYS sharing way 0 with PART_WAYS0");
    // A partition the configuration does not have: the write changes nothing.
    if (cfg.num_parts < 8) begin
      wr_ok(12'h05C, 32'hFFFF, "PART_WAYS7 of an absent partition");
      rd_expect(12'h05C, 32'h0, "PART_WAYS7 of an absent partition");
    end
    // Way 0 leaves every partition; SPM_WAYS = 1 is then accepted and the drain runs; a
    // partition write overlapping it fails; then everything returns.
    for (int n = 0; n < int'(cfg.num_parts); n++) begin
      wr_ok(12'h040 + 12'(4 * n), ways & ~32'h1, $sformatf("PART_WAYS%0d without way 0", n));
      wait_drain();
    end
    wr_ok(12'h024, 32'h1, "SPM_WAYS = way 0");
    wait_drain();
    rd_expect(12'h024, 32'h1, "SPM_WAYS after the drain");
    wr_fail(12'h040, ways, ways & ~32'h1, "PART_WAYS0 sharing way 0 with SPM_WAYS");
    begin
      bit [39:0] b;
      b = 40'(64'(1) << 40) - 40'(cfg.cache_bytes);
      wr_fail(12'h028, 32'h0, b[31:0], "SPM_BASE_LO while SPM_WAYS is not zero");
    end
    wr_ok(12'h024, 32'h0, "SPM_WAYS = 0");
    wait_drain();
    for (int n = 0; n < int'(cfg.num_parts); n++) begin
      wr_ok(12'h040 + 12'(4 * n), ways, $sformatf("PART_WAYS%0d restored", n));
      wait_drain();
    end
    // Maintenance command fields.
    wr_fail(12'h080, 32'h0000_0003, 32'h0, "MNT_CMD.OP = 3");
    wr_fail(12'h080, 32'h0000_0018, 32'h0, "MNT_CMD.SCOPE = 6");
    wr_fail(12'h080, 32'h0000_001C, 32'h0, "MNT_CMD.SCOPE = 7");
    wr_fail(12'h080, 32'h8000_0010, 32'h0, "MNT_CMD.GO with SCOPE 4 and MNT_WAYS = 0");
    if (cfg.num_ways < 16) wr_fail(12'h094, 32'(cfg.num_ways), 32'h0, "MNT_SETWAY.WAY >= NumWays");
    if (cfg.num_banks < 4) begin
      wr_fail(12'h094, 32'(cfg.num_banks) << 4, 32'h0, "MNT_SETWAY.BANK >= NumBanks");
    end
    if (sets < 65536) wr_fail(12'h094, 32'(sets) << 8, 32'h0, "MNT_SETWAY.SET >= sets");
    if (cfg.num_parts < 8) wr_fail(12'h098, 32'(cfg.num_parts), 32'h0, "MNT_PART >= NumParts");
    // Injection fields.
    if (cfg.num_ways < 16) wr_fail(12'h144, 32'(cfg.num_ways), 32'h0, "INJ_SETWAY.WAY >= NumWays");
    if (sets < 65536) wr_fail(12'h144, 32'(sets) << 8, 32'h0, "INJ_SETWAY.SET >= sets");
    if (cfg.num_banks < 4) begin
      wr_fail(12'h140, 32'h8000_0000 | (32'(cfg.num_banks) << 4), 32'h0,
              "INJ_CTRL.ARM with BANK >= NumBanks");
    end
    wr_fail(12'h140, 32'h8000_0000 | (32'd72 << 16), 32'h0, "INJ_CTRL.ARM with BITPOS 72");
    wr_fail(12'h140, 32'h8000_0002 | (32'd71 << 16), 32'h0, "INJ_CTRL.ARM with DBL and BITPOS 71");
    rd_expect(12'h148, 32'h0, "INJ_STATUS after refused arms");
  endtask

  virtual task body();
    sets = cfg.cache_bytes / (64 * cfg.num_banks * cfg.num_ways);
    build_map();
    apb_start();
    step_reset();
    step_unmapped();
    step_ro();
    step_rw();
    step_pslverr();
    // Everything is back at its reset value, but for the records of the drains that step 5
    // started: IRQ_STATUS (cleared here), MNT_STATUS.DONE_COUNT and MNT_RESULT.
    wr_ok(12'h100, 32'hFF, "IRQ_STATUS clear");
    foreach (regs[i]) begin
      if (regs[i].name == "MNT_STATUS" || regs[i].name == "MNT_RESULT") continue;
      rd_expect(regs[i].off, regs[i].rst, {regs[i].name, " at the end"});
    end
  endtask

endclass
