// One register block under test in one configuration, with its APB requester, the models of
// the core-side units (banks' error records, injection answers, performance events, idle
// levels; a maintenance engine that takes and completes commands in order) and the tests. The
// expected register map (offsets, field positions, access types, reset values) comes from the
// IP-XACT export (tb_axl_regs_map); the access rules, the configuration-dependent reset values
// and every behaviour checked come from doc/registers.rst. No internal signal of the design is
// read. Each test is a task in its own file, tb_axl_regs_t_<test>.svh.
module tb_axl_regs_env #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,
    parameter time ClkHalf = 1000,
    parameter time PclkHalf = 5000,
    parameter int unsigned Idx = 0
) (
    output logic        main_done_o,   // every test but the last has finished
    input  logic        start_last_i,  // every instance has finished them: run the last test
    output logic        done_o,
    output int unsigned errors_o
);

  import axl_pkg::*;

  localparam int unsigned NB = Cfg.NumBanks;
  localparam int unsigned NW = Cfg.NumWays;
  localparam int unsigned NP = Cfg.NumParts;
  localparam int unsigned NPorts = Cfg.NumPorts;
  localparam int unsigned Sets = cfg_sets(Cfg);
  localparam logic [15:0] WayMask = 16'((32'd1 << NW) - 1);
  localparam int unsigned AccessTimeout = 400;  // pclk_i cycles
  localparam int unsigned NumCnt = 8;  // performance counters

  int unsigned errors;
  int unsigned checks;
  assign errors_o = errors;

  // A failed check is printed as an error line (the run script fails the run on it) and the
  // test goes on, so that one run reports every failed check.
  function automatic void fail(string msg);
    errors++;
    $display("%%Error: %0t [%0d] %s", $time, Idx, msg);
  endfunction

  // Counts a comparison; fails when got differs from exp.
  function automatic void chk(string what, longint unsigned got, longint unsigned exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  tb_axl_regs_map           m;

  // -------------------------------------------------------------------------------------------
  // Design under test
  // -------------------------------------------------------------------------------------------
  logic                     clk;
  logic                     pclk;
  logic                     rst_n;
  logic                     presetn;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic            [  11:0] paddr;
  logic            [  31:0] pwdata;
  logic            [   3:0] pstrb;
  logic            [   2:0] pprot;
  logic            [  31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  axl_csr_t                 csr;
  logic            [NB-1:0] err_valid;
  axl_err_rec_t    [NB-1:0] err_rec;
  axl_inj_t                 inj;
  logic            [NB-1:0] inj_done;
  axl_pmu_evt_t    [NB-1:0] pmu_evt;
  logic                     pmu_pf;
  logic                     mnt_valid;
  logic                     mnt_ready;
  axl_mnt_cmd_t             mnt_cmd;
  logic                     mnt_done;
  axl_mnt_status_t          mnt_status;
  logic                     mnt_busy;
  logic            [NB-1:0] idle;
  logic                     irq_err;
  logic                     irq_maint;

  axl_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .pclk_i         (pclk),
      .presetn_i      (presetn),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_mode_i    (1'b0),
      .csr_o          (csr),
      .err_valid_i    (err_valid),
      .err_i          (err_rec),
      .inj_o          (inj),
      .inj_done_i     (inj_done),
      .pmu_evt_i      (pmu_evt),
      .pmu_pf_issued_i(pmu_pf),
      .mnt_cmd_valid_o(mnt_valid),
      .mnt_cmd_ready_i(mnt_ready),
      .mnt_cmd_o      (mnt_cmd),
      .mnt_done_i     (mnt_done),
      .mnt_status_i   (mnt_status),
      .mnt_busy_i     (mnt_busy),
      .idle_i         (idle),
      .irq_err_o      (irq_err),
      .irq_maint_o    (irq_maint)
  );

  initial begin
    clk = 1'b0;
    #(Idx * 317 + 3);
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    forever #(PclkHalf) pclk = ~pclk;
  end

  // -------------------------------------------------------------------------------------------
  // Core-side monitor: clk_i cycles, inj_o strobes, commands taken, the valid/ready rule of
  // mnt_cmd_*, the cycles in which csr_o.spm_ways and irq_maint_o change. Sampled at the rising
  // edge (values of the cycle that ends); the inputs are driven at the falling edge.
  // -------------------------------------------------------------------------------------------
  longint unsigned cyc;
  int unsigned inj_cnt;
  axl_inj_t inj_last;
  axl_mnt_cmd_t eng_q[$];  // commands taken and not completed, in order
  int unsigned taken_cnt;
  axl_mnt_cmd_t taken_last;
  bit hold_chk;
  axl_mnt_cmd_t hold_cmd;
  logic [15:0] spm_prev;
  longint unsigned spm_chg_cyc;
  logic irq_maint_prev;
  longint unsigned irq_maint_rise;
  longint unsigned done_cyc;  // cycle of the last mnt_done_i pulse

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (inj.valid) begin
        inj_cnt++;
        inj_last = inj;
      end
      if (mnt_valid && mnt_ready) begin
        eng_q.push_back(mnt_cmd);
        taken_cnt++;
        taken_last = mnt_cmd;
      end
      if (hold_chk && (mnt_valid !== 1'b1 || mnt_cmd !== hold_cmd)) begin
        fail("mnt_cmd_o changed or was withdrawn before mnt_cmd_ready_i");
      end
      hold_chk = mnt_valid && !mnt_ready;
      hold_cmd = mnt_cmd;
      if (mnt_done) done_cyc = cyc;
    end else begin
      hold_chk = 1'b0;
    end
    if (csr.spm_ways !== spm_prev) spm_chg_cyc = cyc;
    spm_prev = csr.spm_ways;
    if (irq_maint && !irq_maint_prev) irq_maint_rise = cyc;
    irq_maint_prev = irq_maint;
  end

  // The engine model is busy from the cycle after it takes a command until its last completion.
  always @(negedge clk) mnt_busy = (eng_q.size() != 0);

  // -------------------------------------------------------------------------------------------
  // APB requester
  // -------------------------------------------------------------------------------------------
  int unsigned min_cycles = 1000;
  int unsigned max_cycles = 0;
  int unsigned accesses;
  bit          apb_abandon;  // a test resets the APB side under an access: stop waiting

  task automatic apb(input bit wr, input logic [11:0] a, input logic [31:0] d, input logic [3:0] s,
                     output logic [31:0] rdata, output logic err);
    int unsigned cycles;
    @(negedge pclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = a;
    pwdata = wr ? d : 32'($urandom());
    pstrb = wr ? s : 4'h0;
    pprot = 3'($urandom());
    cycles = 1;
    @(negedge pclk);
    penable = 1'b1;
    cycles++;
    #1;
    while (pready !== 1'b1) begin
      @(negedge pclk);
      #1;
      cycles++;
      if (apb_abandon) begin
        rdata = 'x;
        err = 'x;
        psel = 1'b0;
        penable = 1'b0;
        return;
      end
      if (cycles > AccessTimeout) begin
        fail($sformatf("no PREADY after %0d cycles at 0x%03h", cycles, a));
        $fatal(1, "access time-out");
      end
    end
    rdata = prdata;
    err   = pslverr;
    accesses++;
    if (cycles < min_cycles) min_cycles = cycles;
    if (cycles > max_cycles) max_cycles = cycles;
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Read that must succeed; returns the value.
  task automatic rd(input string name, output logic [31:0] v);
    logic err;
    apb(1'b0, 12'(m.off(name)), '0, 4'h0, v, err);
    chk({"PSLVERR of a read of ", name}, err, 0);
  endtask

  task automatic rd_chk(input string name, input logic [31:0] exp, input logic [31:0] mask);
    logic [31:0] v;
    rd(name, v);
    chk({"read of ", name}, v & mask, exp & mask);
  endtask

  task automatic rd_fld(input string name, input string fname, input longint unsigned exp);
    logic [31:0] v;
    rd(name, v);
    chk({"read of ", name, ".", fname}, m.fx(name, fname, v), exp);
  endtask

  // Write with all byte strobes; expects PSLVERR = exp_err and PRDATA = 0.
  task automatic wr(input string name, input logic [31:0] d, input bit exp_err = 1'b0);
    logic [31:0] v;
    logic err;
    apb(1'b1, 12'(m.off(name)), d, 4'hF, v, err);
    chk($sformatf("PSLVERR of a write of 0x%08h to %s", d, name), err, exp_err);
    chk({"PRDATA of a write to ", name}, v, 0);
  endtask

  task automatic cwait(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // -------------------------------------------------------------------------------------------
  // Core-side drivers
  // -------------------------------------------------------------------------------------------
  // One cycle of error records: bank k reports r[k] where v[k].
  task automatic err_send(input logic [NB-1:0] v, input axl_err_rec_t r[NB]);
    @(negedge clk);
    err_valid = v;
    for (int k = 0; k < NB; k++) err_rec[k] = r[k];
    @(negedge clk);
    err_valid = '0;
  endtask

  task automatic inj_answer(input int unsigned bank);
    @(negedge clk);
    inj_done[bank] = 1'b1;
    @(negedge clk);
    inj_done = '0;
  endtask

  // Completes the oldest command taken by the engine model with response resp.
  task automatic mnt_complete(input axl_resp_e resp);
    @(negedge clk);
    if (eng_q.size() == 0) fail("test error: completion with no command taken");
    mnt_done = 1'b1;
    mnt_status.resp = resp;
    @(negedge clk);
    mnt_done   = 1'b0;
    mnt_status = '0;
    if (eng_q.size() != 0) void'(eng_q.pop_front());
  endtask

  // Performance events: random per bank while pmu_rand_on, occupancy changes while
  // occ_rand_on; the model counts what was driven.
  bit pmu_rand_on;
  bit occ_rand_on;
  bit occ_drain_on;  // departures of every counted line, as fast as possible
  logic [31:0] pm_sel[NumCnt];  // PMUn_EVTSEL as written
  longint unsigned pm_exp[NumCnt];  // counts of the events driven
  int occ_exp[MaxParts];

  function automatic bit evt_bit(axl_pmu_evt_t e, int unsigned ev);
    case (ev)
      2: return e.rd_hit;
      3: return e.rd_miss;
      4: return e.wr_hit;
      5: return e.wr_miss;
      6: return e.amo;
      7: return e.park;
      8: return e.replay;
      9: return e.evict;
      10: return e.wb;
      11: return e.mshr_full;
      12: return e.pf_useful;
      13: return e.pf_late;
      14: return e.ecc_corr;
      15: return e.ecc_uncorr;
      default: return 1'b0;
    endcase
  endfunction

  // Events of one cycle that counter n adds (events 2 to 16; the cycle event is checked apart).
  function automatic int unsigned evt_add(int unsigned n, axl_pmu_evt_t e[NB], logic pf);
    int unsigned ev;
    int unsigned add;
    logic [5:0] src_mask;
    logic [7:0] part_mask;
    ev = m.fx("PMU0_EVTSEL", "EVENT", pm_sel[n]);
    src_mask = 6'(m.fx("PMU0_EVTSEL", "SRC_MASK", pm_sel[n]));
    part_mask = 8'(m.fx("PMU0_EVTSEL", "PART_MASK", pm_sel[n]));
    add = 0;
    if (ev == 16) return 32'(pf);
    for (int k = 0; k < NB; k++) begin
      if (!evt_bit(e[k], ev)) continue;
      if (ev inside {[2 : 7], 12, 13}) begin
        if (32'(e[k].ev_src) > 5 || !src_mask[e[k].ev_src] || !part_mask[e[k].ev_part]) continue;
      end
      add++;
    end
    return add;
  endfunction

  always @(negedge clk) begin
    axl_pmu_evt_t e[NB];
    logic pf;
    int occ_now[MaxParts];
    pf = 1'b0;
    for (int k = 0; k < NB; k++) e[k] = '0;
    if (pmu_rand_on) begin
      for (int k = 0; k < NB; k++) begin
        logic [13:0] bits;
        bits = 14'($urandom());
        {e[k].rd_hit, e[k].rd_miss, e[k].wr_hit, e[k].wr_miss, e[k].amo, e[k].park,
         e[k].replay, e[k].evict, e[k].wb, e[k].mshr_full, e[k].pf_useful, e[k].pf_late,
         e[k].ecc_corr, e[k].ecc_uncorr} = bits;
        e[k].ev_src = axl_src_e'($urandom_range(7, 0));
        e[k].ev_part = 3'($urandom());
      end
      pf = 1'($urandom());
    end
    if (occ_rand_on) begin
      occ_now = occ_exp;
      for (int k = 0; k < NB; k++) begin
        int unsigned p;
        p = $urandom_range(NP - 1, 0);
        if ($urandom_range(2, 0) != 0) begin
          e[k].occ_inc = 1'b1;
          e[k].occ_inc_part = 3'(p);
          occ_exp[p]++;
        end
        p = $urandom_range(NP - 1, 0);
        // Departures only of lines counted before this cycle.
        if (occ_now[p] > 0 && $urandom_range(2, 0) == 0) begin
          e[k].occ_dec = 1'b1;
          e[k].occ_dec_part = 3'(p);
          occ_now[p]--;
          occ_exp[p]--;
        end
      end
    end
    if (occ_drain_on) begin
      occ_now = occ_exp;
      for (int k = 0; k < NB; k++) begin
        for (int p = 0; p < NP; p++) begin
          if (occ_now[p] > 0) begin
            e[k].occ_dec = 1'b1;
            e[k].occ_dec_part = 3'(p);
            occ_now[p]--;
            occ_exp[p]--;
            break;
          end
        end
      end
    end
    if (pmu_rand_on) begin
      for (int n = 0; n < NumCnt; n++) pm_exp[n] += longint'(evt_add(n, e, pf));
    end
    for (int k = 0; k < NB; k++) pmu_evt[k] = e[k];
    pmu_pf = pf;
  end

  // -------------------------------------------------------------------------------------------
  // Expected values from the document: implemented bits and reset values per configuration
  // -------------------------------------------------------------------------------------------
  // Bits of register r that exist in this configuration ("Fields of a width the configuration
  // does not have read as zero and ignore writes").
  function automatic logic [31:0] impl_mask(string r);
    int unsigned n;
    logic [31:0] mk;
    mk = '1;
    if (r == "SPM_WAYS" || r == "MNT_WAYS") mk = 32'(WayMask);
    if (r.len() == 10 && r.substr(0, 8) == "PART_WAYS") begin
      n  = r.substr(9, 9).atoi();
      mk = (n < NP) ? 32'(WayMask) : 32'h0;
    end
    if (r.len() == 10 && r.substr(0, 8) == "PORT_USER") begin
      n  = r.substr(9, 9).atoi();
      mk = (n < NPorts) ? '1 : 32'h0;
    end
    if (r.len() == 8 && r.substr(0, 6) == "PMU_OCC") begin
      n  = r.substr(7, 7).atoi();
      mk = (n < NP) ? '1 : 32'h0;
    end
    if (r.len() == 13 && r.substr(0, 11) == "ERR_CE_COUNT") begin
      n  = r.substr(12, 12).atoi();
      mk = (n < NB) ? '1 : 32'h0;
    end
    if (r == "PORT_WEIGHT") begin
      mk = '0;
      for (int p = 0; p < NPorts; p++) mk |= m.fmask(r, $sformatf("W%0d", p));
    end
    if (r == "PF_CTRL") begin
      mk = ~m.fmask(r, "PART_ENABLE") | m.fv(r, "PART_ENABLE", (1 << NP) - 1);
    end
    if (r == "HASH_MASK0" && NB == 1) mk = '0;
    if (r == "HASH_MASK1" && NB < 4) mk = '0;
    if (r == "SPM_BASE_LO") mk = 32'hFFFF_FFFF << $clog2(Cfg.CacheBytes);
    return mk;
  endfunction

  // Reset value of register r: the IP-XACT value with the configuration rules of the
  // description (axl_reset) applied.
  function automatic logic [31:0] reset_of(string r);
    logic [31:0] v;
    v = m.get(r).reset;
    if (r == "CONFIG0") begin
      v = m.fv(r, "NUM_PORTS", NPorts) | m.fv(r, "NUM_BANKS", NB) | m.fv(r, "NUM_WAYS", NW) |
          m.fv(r, "NUM_PARTS", NP) | m.fv(r, "SETS_LOG2", $clog2(Sets)) |
          m.fv(r, "CACHE_KIB_LOG2", $clog2(Cfg.CacheBytes / 1024));
    end
    if (r == "CONFIG1") begin
      v = m.fv(r, "NUM_MSHR", Cfg.NumMshr) | m.fv(r, "NUM_WB", Cfg.NumWb) |
          m.fv(r, "NUM_STREAMS", Cfg.NumStreams) | m.fv(r, "PF_BUDGET", Cfg.PfBudget) |
          m.fv(r, "NUM_MEM_PORTS", Cfg.NumMemPorts) | m.fv(r, "PORT_WIDTH", Cfg.PortDataW == 128) |
          m.fv(r, "MEM_WIDTH", Cfg.MemDataW == 128);
    end
    if (r == "SPM_BASE_LO") v = 32'(64'h1_0000_0000 - 64'(Cfg.CacheBytes));
    if (r == "PF_CTRL") begin
      v = m.fv(r, "PART_ENABLE", (1 << NP) - 1) | m.fv(r, "STREAMS", Cfg.NumStreams) |
          m.fv(r, "MSHR_RESERVE", (Cfg.NumMshr / 16 > 0) ? Cfg.NumMshr / 16 : 1);
    end
    if (r == "PF_DEPTH") v = m.fv(r, "MAX_DEPTH", Cfg.PfBudget) | m.fv(r, "BUDGET", Cfg.PfBudget);
    return v & impl_mask(r);
  endfunction

  // Registers without a writable field (PSLVERR on every write).
  function automatic bit read_only(string r);
    tb_axl_regs_map::reg_t x;
    x = m.get(r);
    return (x.rw | x.w1c | x.wc | x.wo) == 0;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------------------------
  `include "dv/unit/regs/tb_axl_regs_t_access.svh"
  `include "dv/unit/regs/tb_axl_regs_t_errq.svh"
  `include "dv/unit/regs/tb_axl_regs_t_ce.svh"
  `include "dv/unit/regs/tb_axl_regs_t_inj.svh"
  `include "dv/unit/regs/tb_axl_regs_t_pmu.svh"
  `include "dv/unit/regs/tb_axl_regs_t_mnt.svh"
  `include "dv/unit/regs/tb_axl_regs_t_drain.svh"
  `include "dv/unit/regs/tb_axl_regs_t_reset.svh"

  task automatic reset_both();
    @(negedge pclk);
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (4) @(negedge pclk);
    repeat (4) @(negedge clk);
    presetn = 1'b1;
    rst_n   = 1'b1;
    repeat (8) @(negedge pclk);
    repeat (8) @(negedge clk);
  endtask

  // Both resets fall just after time 0, before the first clock edge, so that every
  // asynchronously reset flop sees a reset edge whatever its random initial state.
  initial begin
    rst_n   = 1'b1;
    presetn = 1'b1;
    #1;
    rst_n = 1'b0;
    presetn = 1'b0;
    done_o = 1'b0;
    main_done_o = 1'b0;
    errors = 0;
    checks = 0;
    cyc = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    err_valid = '0;
    err_rec = '0;
    inj_done = '0;
    mnt_ready = 1'b1;
    mnt_done = 1'b0;
    mnt_status = '0;
    mnt_busy = 1'b0;
    idle = '1;
    pmu_rand_on = 1'b0;
    occ_rand_on = 1'b0;
    occ_drain_on = 1'b0;
    apb_abandon = 1'b0;
    m = new();
    if (!m.load("rtl/regs/axl_l2c_regs.xml")) begin
      foreach (m.errors[i]) fail({"register map: ", m.errors[i]});
      main_done_o = 1'b1;
      done_o = 1'b1;
    end else begin
      reset_both();
      t_access();
      t_errq();
      t_ce();
      t_inj();
      t_pmu();
      t_mnt();
      t_drain();
      t_reset_core();
      t_reset_apb();
      main_done_o = 1'b1;
      wait (start_last_i === 1'b1);
      t_reset_apb_next();
      $display("PERF [%0d] %0d to %0d pclk_i cycles per access, setup included (%0d accesses)",
               Idx, min_cycles, max_cycles, accesses);
      $display("[%0d] %0d checks, %0d errors", Idx, checks, errors);
      done_o = 1'b1;
    end
  end

endmodule
