// amo_err: error responses to atomics, beat by beat and on B (architecture, error table: an
// atomic whose operand word is uncorrectable or poisoned answers SLVERR on B and on R for an
// atomic that returns data, and writes nothing; a refill answered SLVERR or DECERR downstream
// gives the same response to every target of the MSHR, the atomic included, and installs
// nothing). Every atomic kind is sent: AtomicStore, AtomicLoad (two operations, one of them
// big-endian), AtomicSwap and AtomicCompare; the expected response of every R beat and of B is
// stated here from the table, and the scoreboard checks the same against the reference model
// and the old data of every atomic answered OKAY.
//
// 1. Failed refill: each atomic goes to its own line of a DRAM read-error range (SLVERR, then
//    DECERR), not in the cache: every R beat and B carry the range's response.
// 2. Poisoned operand, resident line: a line gets an uncorrectable error in word w
//    (register-armed double-bit injection carried by a whole-line write); each atomic on word w
//    answers SLVERR on every R beat and on B; each atomic on another word of the line answers
//    OKAY; a read of the line answers SLVERR on word w's beat only.
// 3. Poisoned operand from memory: word w of a line not in the cache is poisoned in the DRAM
//    model (RUSER on the refill); the atomic on word w, which misses and is replayed after the
//    install, answers SLVERR on every R beat and on B.
// Not reached here: an atomic with no cacheable way (every way given to the scratchpad), which
// the register rules do not allow at the top (PART_WAYSn may be neither zero nor overlap
// SPM_WAYS).
class axl_test_amo_err extends axl_test_ras_base;

  localparam bit [33:0] SlvBase = 34'h02B0_0000;
  localparam bit [33:0] DecBase = 34'h02B1_0000;
  localparam bit [33:0] PoisBase = 34'h02B2_0000;
  localparam bit [33:0] MemBase = 34'h02B3_0000;
  localparam int NumKinds = 5;

  int n_checked;  // atomics whose responses were checked here

  function new(axl_env_cfg cfg);
    super.new("amo_err", cfg);
    axuser = user_no_prefetch();
    n_checked = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 2;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  // Kind k: AWATOP and the AWSIZE of its data (Compare: 8 bytes outbound, 4-byte operand).
  function void kind(int k, output bit [5:0] atop, output bit [2:0] size, output string nm);
    case (k)
      0: begin
        atop = 6'b01_0000;  // AtomicStore ADD
        size = 3'd3;
        nm   = "AtomicStore ADD";
      end
      1: begin
        atop = 6'b10_0000;  // AtomicLoad ADD
        size = 3'd3;
        nm   = "AtomicLoad ADD";
      end
      2: begin
        atop = 6'b10_1110;  // AtomicLoad UMAX, big-endian
        size = 3'd2;
        nm   = "AtomicLoad UMAX big-endian";
      end
      3: begin
        atop = axl_ref_amo::AtopSwap;
        size = 3'd3;
        nm   = "AtomicSwap";
      end
      default: begin
        atop = axl_ref_amo::AtopCompare;
        size = 3'd3;
        nm   = "AtomicCompare";
      end
    endcase
  endfunction

  // Sends atomic kind k to `a` and checks B and every R beat against `exp`.
  task one(int p, int k, bit [39:0] a, axl_pkg::axl_resp_e exp, string what);
    axl_axi_txn t;
    bit [5:0] atop;
    bit [2:0] size;
    string nm;
    kind(k, atop, size, nm);
    t = atomic(p, atop, a, size, {$urandom(), $urandom()}, {$urandom(), $urandom()}, 6'(8 + k));
    t.user = axuser;
    do_txn(t);
    n_checked++;
    if (t.bresp != exp) begin
      fail($sformatf("%s: %s %s: BRESP %0d, expected %0d", what, nm, t.sprint(), t.bresp, exp));
    end
    if (axl_ref_amo::has_rdata(atop)) begin
      if (t.rresp.size() != 1) begin
        fail($sformatf("%s: %s %s: %0d R beats, expected 1", what, nm, t.sprint(), t.rresp.size()));
      end
      foreach (t.rresp[i]) begin
        if (t.rresp[i] != exp) begin
          fail($sformatf(
               "%s: %s %s: R beat %0d RRESP %0d, expected %0d",
               what,
               nm,
               t.sprint(),
               i,
               t.rresp[i],
               exp
               ));
        end
      end
    end else if (t.rresp.size() != 0) begin
      fail($sformatf("%s: %s %s: %0d R beats, expected none", what, nm, t.sprint(), t.rresp.size()
           ));
    end
  endtask

  task phase_refill(int p);
    for (int k = 0; k < NumKinds; k++) begin
      one(p, k, {SlvBase + 34'(8 * p + k), 6'd8}, axl_pkg::AXL_RESP_SLVERR, "refill SLVERR");
      one(p, k, {DecBase + 34'(8 * p + k), 6'd16}, axl_pkg::AXL_RESP_DECERR, "refill DECERR");
    end
  endtask

  task phase_poison(int p, int n);
    bit [33:0] l;
    int unsigned w;
    int unsigned o;
    l = PoisBase + 34'(4 * n);
    w = (3 * n + 1) % 8;
    o = (w + 3) % 8;
    write_bytes(p, l, 0, 64);
    inj_arm(env.ref_mem.map.bank_of(l), w, 11 + 3 * w, 1'b1);
    write_bytes(p, l, 0, 64);
    inj_wait();
    model_poison(l, w);
    for (int k = 0; k < NumKinds; k++) begin
      one(p, k, {l, 6'(8 * w)}, axl_pkg::AXL_RESP_SLVERR, $sformatf("poisoned word %0d", w));
      one(p, k, {l, 6'(8 * o)}, axl_pkg::AXL_RESP_OKAY, $sformatf("word %0d beside poison", o));
    end
    read_expect(p, l, 8'(1 << w), $sformatf("line after atomics on poisoned word %0d", w));
  endtask

  task phase_mem(int p, int n);
    bit [33:0] l;
    int unsigned w;
    for (int k = 0; k < NumKinds; k++) begin
      l = MemBase + 34'(16 * n + k);
      w = (k + n) % 8;
      axl_dram_model::set_poison({l, 6'(8 * w)}, 1'b1);
      model_poison(l, w);
      one(p, k, {l, 6'(8 * w)}, axl_pkg::AXL_RESP_SLVERR, $sformatf("word %0d poisoned in memory", w
          ));
    end
  endtask

  virtual task body();
    apb_start();
    env.add_read_err_range({SlvBase, 6'd0}, {SlvBase + 34'd63, 6'h3f}, axl_pkg::AXL_RESP_SLVERR);
    env.add_read_err_range({DecBase, 6'd0}, {DecBase + 34'd63, 6'h3f}, axl_pkg::AXL_RESP_DECERR);
    for (int p = 0; p < int'(cfg.num_ports); p++) phase_refill(p);
    note("failed refills checked");
    for (int p = 0; p < int'(cfg.num_ports); p++) phase_poison(p, p);
    note("poisoned resident operands checked");
    for (int p = 0; p < int'(cfg.num_ports); p++) phase_mem(p, p);
    note($sformatf("%0d atomics checked", n_checked));
  endtask

endclass
