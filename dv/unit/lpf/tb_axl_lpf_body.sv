// Body of the list prefetcher unit testbench, shared by the per-configuration tops tb_axl_lpf_gw,
// tb_axl_lpf_ctl and tb_axl_lpf_smoke. doc/lpf.rst is the specification it checks; the
// expected values come from the reference model dv/model/axl_ref_lpf.svh (one per engine) and
// the list memory dv/model/axl_ref_lpf_mem.svh, never from the design.
//
// Bank side: the bench drives the banks' events (one per bank per cycle, from the bank the line
// hashes to) and the free MSHR counts, and plays the cache for the demand accesses of its
// workloads: a line the unit prefetched and the bench answered is resident (the next demand
// access gives PF_HIT), a line whose prefetch is still outstanding gives INFLIGHT_HIT, any other
// line DEMAND_MISS. Crossbar side: it takes the unit's requests under a ready profile and
// answers each after a latency: list reads from the list memory, list writes into it, prefetches
// with OKAY, pf_drop or an injected error. Every request is checked on its handshake against the
// model (fields, list line order and content, prefetch order and depth, slots, credits); the
// E2 strobes of every event, the handshake strobes and the status at quiet points are compared
// with the model. The directed cases are the tasks of tb_axl_lpf_t_*.svh.
`include "dv/model/axl_ref_lpf_mem.svh"
`include "dv/model/axl_ref_lpf.svh"
`include "dv/unit/lpf/tb_axl_lpf_chase.svh"

module tb_axl_lpf_body #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration under test
    parameter string CfgName = "gateway"  // name printed in the log
);

  import axl_pkg::*;
  import axl_lpf_pkg::*;

  localparam int unsigned NumEngines = Cfg.NumPorts;
  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned WayCntW = $clog2(NumWays + 1);
  localparam int unsigned SelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned SetW = cfg_set_w(Cfg);
  localparam int unsigned CacheLines = Cfg.CacheBytes / LineBytes;
  localparam int unsigned MissLat = 100;  // cycles: demand miss to its data
  localparam int unsigned HitLat = 10;  // cycles: demand hit to its data
  localparam int unsigned LagCycles = 8;  // cycles: an event's match to the latest request
                                          // that may still be of an entry it skipped
  localparam int unsigned SkipLat = 5;  // cycles: an event's match to the first request that
                                        // may pass over the entries it skipped
  localparam int unsigned MHist = 4000;  // cycles of match pointer history kept
  localparam int unsigned E2Lat = 3;  // cycles: event strobe to its E2 strobes
  localparam int unsigned E2Slack = 8;  // E2 strobes at most this much later
  localparam int unsigned CmdLat = 4;  // cycles: command strobe (or the status showing ERROR)
                                       // to the last request that may still leave
  localparam int unsigned LowLat = 4;  // cycles for a free count to stop issues to its bank
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned QuietCycles = 16;  // cycles an engine must stay quiet to settle
  localparam int unsigned SettleMax = 4000;
  localparam time HalfPeriod = 5;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [LineBits-1:0] data_t;

  // One request in flight at the bench's crossbar.
  typedef struct {
    axl_req_t req;
    int unsigned eng;
    line_t line;
    int unsigned bank;
    longint due;
    axl_resp_e resp;
    logic [WordsPerLine-1:0] poison;
    bit drop;
  } fl_t;

  // -------------------------------------------------------------------------------------------
  // Design
  // -------------------------------------------------------------------------------------------
  logic                                         clk;
  logic                                         rst_n;
  axl_lpf_cfg_t    [NumEngines-1:0]             cfg;
  logic            [NumEngines-1:0]             cmd_valid;
  axl_lpf_cmd_t    [NumEngines-1:0]             cmd;
  axl_lpf_status_t [NumEngines-1:0]             status;
  axl_csr_t                                     csr;
  logic            [   NumWays-1:0][  WayW-1:0] spm_way;
  logic            [   WayCntW-1:0]             spm_num_ways;
  logic            [  NumBanks-1:0]             evt_valid;
  axl_lpf_event_t  [  NumBanks-1:0]             evt;
  logic            [  NumBanks-1:0][MshrIdxW:0] mshr_free;
  logic                                         req_valid;
  logic                                         req_ready;
  axl_req_t                                     req;
  logic                                         rsp_valid;
  logic                                         rsp_ready;
  axl_rsp_t                                     rsp;
  axl_lpf_pmu_t    [NumEngines-1:0]             pmu;

  axl_lpf #(
      .Cfg       (Cfg),
      .NumEngines(NumEngines)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .test_mode_i   (1'b0),
      .cfg_i         (cfg),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .status_o      (status),
      .csr_i         (csr),
      .spm_way_i     (spm_way),
      .spm_num_ways_i(spm_num_ways),
      .evt_valid_i   (evt_valid),
      .evt_i         (evt),
      .mshr_free_i   (mshr_free),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_o         (req),
      .rsp_valid_i   (rsp_valid),
      .rsp_ready_o   (rsp_ready),
      .rsp_i         (rsp),
      .pmu_o         (pmu)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  longint cycle;
  bit trace;  // +lpf_trace: print every command and request
  string only_case;  // +lpf_case=NAME: run that case of run_all only
  int unsigned errors;
  int unsigned checks;  // checks that compared something (a bench that checks nothing fails)

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Models
  // -------------------------------------------------------------------------------------------
  axl_ref_lpf_mem mem;
  axl_ref_lpf eng[NumEngines];
  longint m_cyc[NumEngines][$];  // match pointer history: cycle of each change
  int unsigned m_val[NumEngines][$];  // and the value from then on
  longint quiet_from[NumEngines];  // cycle of the last PAUSE, STOP or error of the engine
  // List errors answered and not yet reached by the unpacker: kind, line address, list line
  axl_lpf_err_e pe_kind[NumEngines][$];
  line_t pe_line[NumEngines][$];
  int unsigned pe_n[NumEngines][$];

  // A list error that stops engine e once its unpacker reaches list line n; the model drops
  // the entries from that line on (they never reach the ring).
  function automatic void pend_error(int unsigned e, axl_lpf_err_e k, line_t l, int unsigned n);
    pe_kind[e].push_back(k);
    pe_line[e].push_back(l);
    pe_n[e].push_back(n);
    eng[e].truncate(n);
  endfunction

  // The engine's status shows ERROR: the model takes the pending error of the lowest line.
  function automatic void take_error(int unsigned e);
    int unsigned b;
    if (pe_n[e].size() == 0) begin
      fail($sformatf(
           "engine %0d entered ERROR (%s, line %h) without a list error",
           e,
           status[e].err.name(),
           status[e].err_line
           ));
      eng[e].error(status[e].err, status[e].err_line);
    end else begin
      b = 0;
      foreach (pe_n[e][i]) if (pe_n[e][i] < pe_n[e][b]) b = i;
      eng[e].error(pe_kind[e][b], pe_line[e][b]);
    end
    quiet_from[e] = cycle;
    // Events at E2 after the engine stopped are discarded: those sent in the last cycles may
    // give their strobes or not.
    foreach (e2_cyc[e][i]) if (e2_cyc[e][i] + longint'(E2Lat + 3) >= cycle) e2_opt[e][i] = 1'b1;
    pe_kind[e].delete();
    pe_line[e].delete();
    pe_n[e].delete();
  endfunction
  axl_ref_lpf::e2_t e2_exp[NumEngines][$];  // E2 strobes owed, in event order
  longint e2_cyc[NumEngines][$];  // and the cycle of each event
  bit e2_opt[NumEngines][$];  // and whether it may be missing (the engine stopped meanwhile)
  longint drop_cyc[NumEngines][$];  // cycles of pf_drop answers, for pf_dropped

  // Bank of a line under the bank hash (architecture, "Bank hash").
  function automatic int unsigned bank_of(line_t l);
    return 32'(bank_hash(l, csr.hash_mask, SelW));
  endfunction

  function automatic bit in_spm(line_t l);
    logic [AddrW-1:0] a;
    a = {l, 6'd0};
    return a[AddrW-1:$clog2(Cfg.CacheBytes)] == csr.spm_base[AddrW-1:$clog2(Cfg.CacheBytes)];
  endfunction

  // Match pointer of engine e as it stood at cycle t (changes are kept for MHist cycles).
  function automatic int unsigned m_at(int unsigned e, longint t);
    int unsigned v;
    v = 0;
    while (m_cyc[e].size() > 1 && m_cyc[e][1] + longint'(MHist) <= cycle) begin
      void'(m_cyc[e].pop_front());
      void'(m_val[e].pop_front());
    end
    foreach (m_cyc[e][i]) if (m_cyc[e][i] <= t) v = m_val[e][i];
    return v;
  endfunction

  function automatic void m_note(int unsigned e);
    if (m_val[e].size() == 0 || m_val[e][$] != eng[e].m) begin
      m_cyc[e].push_back(cycle);
      m_val[e].push_back(eng[e].m);
    end
  endfunction

  function automatic void m_clear(int unsigned e);
    m_cyc[e].delete();
    m_val[e].delete();
    m_note(e);
  endfunction

  // Keeps the model's view of the register-side inputs current.
  function automatic void model_cfg();
    for (int unsigned e = 0; e < NumEngines; e++) begin
      eng[e].cfg = cfg[e];
      eng[e].spm_base = csr.spm_base;
      eng[e].spm_num_ways = 32'(spm_num_ways);
    end
    mem.win_base = csr.spm_base;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Crossbar side
  // -------------------------------------------------------------------------------------------
  fl_t fl[$];  // requests accepted and not answered
  int unsigned ready_pct;  // req_ready probability, percent
  int unsigned lat_lo;  // answer latency range, cycles
  int unsigned lat_hi;
  bit hold_rd;  // list reads are not answered while set
  int unsigned pf_out[NumBanks];  // the unit's prefetches outstanding per bank
  int unsigned low_cnt[NumBanks];
  axl_resp_e pf_resp;  // answer of every prefetch (OKAY, or an error that must change nothing)
  int unsigned drop_pct;  // prefetches answered with pf_drop, percent
  bit req_hold;
  axl_req_t req_prev;
  longint req_vcyc;  // cycle the request on req_o first became valid
  // Counts per engine
  int unsigned n_pf[NumEngines];
  int unsigned n_rd[NumEngines];
  int unsigned n_wr[NumEngines];
  int unsigned n_drop[NumEngines];
  // Bank model: lines the unit prefetched, 1 in flight, 2 resident, until a demand access
  bit [1:0] pfl[line_t];
  longint pf_done[line_t];  // cycle the prefetch of an in-flight line is answered

  function automatic int unsigned count_fl(int unsigned e, axl_op_e op);
    int unsigned c;
    c = 0;
    foreach (fl[i]) if (fl[i].eng == e && fl[i].req.op == op) c++;
    return c;
  endfunction

  function automatic int unsigned count_eng(int unsigned e);
    int unsigned c;
    c = 0;
    foreach (fl[i]) if (fl[i].eng == e) c++;
    return c;
  endfunction

  // Expected fields of a request of engine e (the variable ones copied from the request).
  function automatic axl_req_t exp_fields(int unsigned e, axl_req_t r);
    axl_req_t x;
    x = '0;
    x.op = r.op;
    x.addr = {r.addr[AddrW-1:OffW], 6'd0};
    x.src = AXL_SRC_LPF;
    x.tag = r.tag;
    x.pf_hint = AXL_PF_NONE;
    if (r.op == AXL_OP_PREFETCH) begin
      x.alloc = 1'b1;
      x.part  = eng[e].pf_part();
      x.prot  = r.prot;  // not stated by the specification for a prefetch
    end else begin
      x.alloc = cfg[e].alloc;
      x.part  = cfg[e].part_en ? cfg[e].part : '0;
      x.prot  = cfg[e].prot;
      if (r.op == AXL_OP_SPM_READ || r.op == AXL_OP_SPM_WRITE) begin
        line_t o;
        o = r.addr[AddrW-1:OffW] - line_t'(csr.spm_base >> OffW);
        x.bank_valid = 1'b1;
        x.bank = (SelW == 0) ? '0 : BankW'(o & ((line_t'(1) << SelW) - 1));
        x.way = spm_way[32'((o>>(SelW+SetW))&34'hf)];
      end
      if (r.op == AXL_OP_WRITE || r.op == AXL_OP_SPM_WRITE) begin
        x.wstrb = '1;
        x.wdata = r.wdata;
      end
    end
    return x;
  endfunction

  function automatic void on_req();
    fl_t f;
    int unsigned e;
    int unsigned idx;
    string s;
    axl_req_t x;
    e = 32'(req.tag[5:4]);
    idx = 32'(req.tag[3:0]);
    f.req = req;
    f.eng = e;
    f.line = req.addr[AddrW-1:OffW];
    f.bank = bank_of(f.line);
    f.due = cycle + longint'(lat_lo + ($urandom % (lat_hi - lat_lo + 1)));
    f.resp = AXL_RESP_OKAY;
    f.poison = '0;
    f.drop = 1'b0;
    if (e >= NumEngines) begin
      fail($sformatf("request tag %h names engine %0d of %0d", req.tag, e, NumEngines));
      return;
    end
    if (trace) begin
      $display("cycle %0d: engine %0d %s line %h tag %h", cycle, e, req.op.name(), f.line, req.tag);
    end
    x = exp_fields(e, req);
    if (req !== x) fail($sformatf("engine %0d request fields: %p, expected %p", e, req, x));
    foreach (fl[i]) begin
      if (fl[i].req.tag == req.tag && (fl[i].req.op == AXL_OP_PREFETCH) ==
          (req.op == AXL_OP_PREFETCH) && ((fl[i].req.op inside {AXL_OP_READ, AXL_OP_SPM_READ}) ==
          (req.op inside {AXL_OP_READ, AXL_OP_SPM_READ}))) begin
        fail($sformatf("engine %0d tag %h reused while in flight (op %s)", e, req.tag, req.op.name()
             ));
      end
    end
    if ((eng[e].state != LPF_ST_RUN && req.op inside {AXL_OP_PREFETCH, AXL_OP_READ,
                                                         AXL_OP_SPM_READ}) ||
        eng[e].state == LPF_ST_ERROR) begin
      if (req_vcyc > quiet_from[e] + longint'(CmdLat)) begin
        fail($sformatf(
             "engine %0d: %s of line %h in state %s", e, req.op.name(), f.line, eng[e].state.name()
             ));
      end
    end
    if (eng[e].spm_slot_bad(f.line)) begin
      fail($sformatf(
           "engine %0d: list access to line %h, a scratchpad slot beyond the ways", e, f.line));
    end
    case (req.op)
      AXL_OP_PREFETCH: begin
        n_pf[e]++;
        if (idx >= PfSlots) fail($sformatf("prefetch slot %0d", idx));
        if (count_fl(e, AXL_OP_PREFETCH) >= PfSlots) begin
          fail($sformatf("engine %0d: more than %0d prefetches in flight", e, PfSlots));
        end
        if (pf_out[f.bank] + 1 > NumMshr - 32'(csr.pf_mshr_reserve)) begin
          fail($sformatf(
               "bank %0d: %0d prefetches outstanding, NumMshr - reserve = %0d",
               f.bank,
               pf_out[f.bank] + 1,
               NumMshr - 32'(csr.pf_mshr_reserve)
               ));
        end
        if (low_cnt[f.bank] >= LowLat) begin
          fail($sformatf(
               "prefetch to bank %0d whose free count %0d is at or below the reserve",
               f.bank,
               mshr_free[f.bank]
               ));
        end
        pf_out[f.bank]++;
        s = eng[e].check_prefetch(f.line, m_at(e, req_vcyc - longint'(LagCycles)),
                                  m_at(e, cycle - longint'(SkipLat)));
        if (s != "") fail($sformatf("engine %0d: %s", e, s));
        f.resp = pf_resp;
        f.drop = ($urandom % 100) < drop_pct;
        if (!pfl.exists(f.line)) begin
          pfl[f.line] = 2'd1;
          pf_done[f.line] = f.due;
        end
        checks++;
      end
      AXL_OP_READ, AXL_OP_SPM_READ: begin
        n_rd[e]++;
        if (idx >= ListRdLines) fail($sformatf("list read slot %0d", idx));
        if ((req.op == AXL_OP_SPM_READ) != in_spm(f.line)) begin
          fail($sformatf("list read op %s for line %h", req.op.name(), f.line));
        end
        s = eng[e].check_read(f.line);
        if (s != "") fail($sformatf("engine %0d: %s", e, s));
        begin
          axl_ref_lpf_mem::err_e  a;
          axl_ref_lpf_mem::data_t d;
          a = mem.read(f.line, d);
          f.resp = mem_resp(a);
          f.poison = (a == axl_ref_lpf_mem::LpfMemPoison) ? WordsPerLine'(1 << ($urandom % 8)) : '0;
        end
        checks++;
      end
      AXL_OP_WRITE, AXL_OP_SPM_WRITE: begin
        axl_ref_lpf_mem::err_e a;
        n_wr[e]++;
        if (idx >= ListWrLines) fail($sformatf("list write slot %0d", idx));
        if ((req.op == AXL_OP_SPM_WRITE) != in_spm(f.line)) begin
          fail($sformatf("list write op %s for line %h", req.op.name(), f.line));
        end
        s = eng[e].check_write(f.line, req.wdata);
        if (s != "") fail($sformatf("engine %0d: %s", e, s));
        a = mem.write(f.line, req.wdata);
        f.resp = mem_resp(a);
        checks++;
      end
      default: fail($sformatf("engine %0d: request op %s", e, req.op.name()));
    endcase
    fl.push_back(f);
  endfunction

  function automatic axl_resp_e mem_resp(axl_ref_lpf_mem::err_e a);
    case (a)
      axl_ref_lpf_mem::LpfMemSlverr: return AXL_RESP_SLVERR;
      axl_ref_lpf_mem::LpfMemDecerr: return AXL_RESP_DECERR;
      default: return AXL_RESP_OKAY;
    endcase
  endfunction

  // The answer of request f leaves in this cycle: the model sees what the engine sees.
  function automatic void on_answer(fl_t f);
    int unsigned e;
    e = f.eng;
    case (f.req.op)
      AXL_OP_PREFETCH: begin
        pf_out[f.bank]--;
        if (f.drop) begin
          n_drop[e]++;
          drop_cyc[e].push_back(cycle);
        end
        if (pfl.exists(f.line) && pfl[f.line] == 2'd1) begin
          if (f.drop || f.resp != AXL_RESP_OKAY) pfl.delete(f.line);
          else pfl[f.line] = 2'd2;
        end
      end
      AXL_OP_READ, AXL_OP_SPM_READ: begin
        // A line's errors count when the unpacker reaches it, in list order; a line past the
        // end line is never decoded (specification, "Lines beyond the end").
        int unsigned n;
        n = 32'(f.line - eng[e].buf_line(eng[e].sel, 0));
        if (eng[e].state != LPF_ST_ERROR && eng[e].in_list(n)) begin
          if (f.resp != AXL_RESP_OKAY) pend_error(e, LPF_ERR_RD_RESP, f.line, n);
          else if (f.poison != 0) pend_error(e, LPF_ERR_RD_POISON, f.line, n);
          else if (eng[e].fmt_err && n == eng[e].fmt_n) pend_error(e, LPF_ERR_FORMAT, f.line, n);
        end
      end
      default: begin
        if (f.resp != AXL_RESP_OKAY && eng[e].state != LPF_ST_ERROR) begin
          eng[e].error(LPF_ERR_WR_RESP, f.line);
          quiet_from[e] = cycle;
          foreach (e2_cyc[e][i]) if (e2_cyc[e][i] + longint'(E2Lat + 3) >= cycle) e2_opt[e][i] = 1;
        end
      end
    endcase
  endfunction

  // -------------------------------------------------------------------------------------------
  // Per-cycle checks (after the inputs of the cycle have settled)
  // -------------------------------------------------------------------------------------------
  function automatic void check_pmu();
    for (int unsigned e = 0; e < NumEngines; e++) begin
      bit hs_pf;
      bit hs_rd;
      bit hs_wr;
      axl_ref_lpf::e2_t got;
      hs_pf = req_valid && req_ready && 32'(req.tag[5:4]) == e && req.op == AXL_OP_PREFETCH;
      hs_rd = req_valid && req_ready && 32'(req.tag[5:4]) == e &&
          req.op inside {AXL_OP_READ, AXL_OP_SPM_READ};
      hs_wr = req_valid && req_ready && 32'(req.tag[5:4]) == e &&
          req.op inside {AXL_OP_WRITE, AXL_OP_SPM_WRITE};
      if (pmu[e].pf_issued !== hs_pf || pmu[e].list_rd !== hs_rd || pmu[e].list_wr !== hs_wr) begin
        fail($sformatf(
             "engine %0d PMU pf_issued %b list_rd %b list_wr %b, handshakes %b %b %b",
             e,
             pmu[e].pf_issued,
             pmu[e].list_rd,
             pmu[e].list_wr,
             hs_pf,
             hs_rd,
             hs_wr
             ));
      end
      if (pmu[e].evt_drop !== 1'b0) fail($sformatf("engine %0d: evt_drop (events paced)", e));
      // pf_dropped in the cycle of the pf_drop answer or the one after
      while (drop_cyc[e].size() > 0 && drop_cyc[e][0] + 1 < cycle) begin
        fail($sformatf(
             "engine %0d: no pf_dropped for the pf_drop answer of cycle %0d", e, drop_cyc[e][0]));
        void'(drop_cyc[e].pop_front());
      end
      if (pmu[e].pf_dropped === 1'b1) begin
        if (drop_cyc[e].size() == 0) fail($sformatf("engine %0d: pf_dropped without pf_drop", e));
        else void'(drop_cyc[e].pop_front());
      end
      got = '{pmu[e].rec, pmu[e].match, pmu[e].match_miss, pmu[e].pf_useful, pmu[e].pf_late};
      while (e2_cyc[e].size() > 0 && e2_cyc[e][0] + longint'(E2Lat + E2Slack) < cycle) begin
        if (!e2_opt[e][0]) begin
          fail($sformatf(
               "engine %0d: no E2 strobe for the event of cycle %0d (expected %p)",
               e,
               e2_cyc[e][0],
               e2_exp[e][0]
               ));
        end else if (e2_exp[e][0].rec && eng[e].rec_count > 0) begin
          eng[e].rec_count--;  // discarded by the stopped engine: not recorded
        end
        void'(e2_cyc[e].pop_front());
        void'(e2_exp[e].pop_front());
        void'(e2_opt[e].pop_front());
      end
      if (got != '{0, 0, 0, 0, 0}) begin
        if (e2_exp[e].size() == 0) begin
          fail($sformatf("engine %0d: E2 strobes %p without an event", e, got));
        end else begin
          if (e2_cyc[e][0] + longint'(E2Lat) > cycle) begin
            fail($sformatf(
                 "engine %0d: E2 strobes %0d cycles after the event, at least %0d",
                 e,
                 cycle - e2_cyc[e][0],
                 E2Lat
                 ));
          end
          if (got != e2_exp[e][0]) begin
            fail($sformatf(
                 "engine %0d: E2 strobes %p for the event of cycle %0d, expected %p",
                 e,
                 got,
                 e2_cyc[e][0],
                 e2_exp[e][0]
                 ));
          end
          void'(e2_cyc[e].pop_front());
          void'(e2_exp[e].pop_front());
          void'(e2_opt[e].pop_front());
          checks++;
        end
      end
    end
  endfunction

  function automatic void observe();
    if ($isunknown({req_valid, rsp_ready})) fail("req_valid_o or rsp_ready_o is X");
    if (rsp_ready !== 1'b1) fail("rsp_ready_o low");
    if (req_hold && (!req_valid || req !== req_prev)) fail("request changed before it was taken");
    if (req_valid && !req_hold) req_vcyc = cycle;
    check_pmu();
    for (int unsigned e = 0; e < NumEngines; e++) begin
      // The status shows a command's state three cycles after its strobe.
      if (status[e].state == LPF_ST_ERROR && eng[e].state != LPF_ST_ERROR &&
          cycle > cmd_cyc[e] + 3) begin
        take_error(e);
      end
    end
    if (req_valid && req_ready) on_req();
    req_hold = req_valid && !req_ready;
    req_prev = req;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (32'(mshr_free[k]) <= 32'(csr.pf_mshr_reserve)) low_cnt[k]++;
      else low_cnt[k] = 0;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Driving, on the falling edge
  // -------------------------------------------------------------------------------------------
  // Events waiting for their bank's strobe, in the order the stimulus made them. Each cycle
  // the bench sends from the head, in order, at most one per bank, and for each engine only in
  // rising bank index within the cycle (the engine takes the events of one cycle in bank index
  // order: specification, "Event order"); it stops at the first it cannot send.
  axl_lpf_event_t evq[$];
  longint last_evt[NumEngines];  // cycle of the last event sent that belongs to the engine
  longint cmd_cyc[NumEngines];  // cycle of the last command strobe of the engine

  function automatic void drive();
    logic [NumEngines-1:0] eng_used;
    int eng_bank[NumEngines];  // highest bank index sent this cycle per engine
    int unsigned pick;
    bit found;
    evt_valid = '0;
    eng_used  = '0;
    while (evq.size() > 0) begin
      axl_lpf_event_t ev;
      int unsigned k;
      bit clash;
      ev = evq[0];
      k = bank_of(ev.pf.line);
      clash = evt_valid[k];
      for (int unsigned e = 0; e < NumEngines; e++) begin
        if (eng[e].belongs(ev) && eng_used[e] && int'(k) <= eng_bank[e]) clash = 1'b1;
      end
      if (clash) break;
      void'(evq.pop_front());
      evt_valid[k] = 1'b1;
      evt[k] = ev;
      for (int unsigned e = 0; e < NumEngines; e++) begin
        axl_ref_lpf::e2_t o;
        if (eng[e].belongs(ev)) begin
          last_evt[e] = cycle;
          eng_used[e] = 1'b1;
          eng_bank[e] = int'(k);
        end
        o = eng[e].on_event(ev);
        m_note(e);
        if (o != '{0, 0, 0, 0, 0}) begin
          e2_exp[e].push_back(o);
          e2_cyc[e].push_back(cycle);
          e2_opt[e].push_back(1'b0);
        end
      end
    end
    rsp_valid = 1'b0;
    rsp = '0;
    found = 1'b0;
    pick = 0;
    foreach (fl[i]) begin
      if (!found && fl[i].due <= cycle &&
          !(hold_rd && fl[i].req.op inside {AXL_OP_READ, AXL_OP_SPM_READ})) begin
        found = 1'b1;
        pick  = i;
      end
    end
    if (found) begin
      fl_t f;
      f = fl[pick];
      fl.delete(pick);
      if (trace) begin
        $display("cycle %0d: engine %0d answer %s line %h tag %h resp %s poison %h drop %0d", cycle,
                 f.eng, f.req.op.name(), f.line, f.req.tag, f.resp.name(), f.poison, f.drop);
      end
      rsp_valid = 1'b1;
      rsp.src = AXL_SRC_LPF;
      rsp.tag = f.req.tag;
      rsp.op = f.req.op;
      rsp.resp = f.resp;
      if (f.req.op inside {AXL_OP_READ, AXL_OP_SPM_READ}) begin
        rsp.rdata  = mem.peek(f.line);
        rsp.poison = f.poison;
      end
      rsp.pf_drop = f.drop;
      on_answer(f);
    end
    req_ready = ($urandom % 100) < ready_pct;
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) continue;
      drive();
      #2;
      observe();
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // -------------------------------------------------------------------------------------------
  // Stimulus helpers
  // -------------------------------------------------------------------------------------------
  // A demand access of port `port` to line l, as its bank reports it; returns the kind.
  function automatic axl_pf_event_e access (line_t l, int unsigned port, logic [2:0] part,
                                            bit write = 1'b0, axl_pf_hint_e hint = LpfHint);
    axl_lpf_event_t ev;
    axl_pf_event_e  k;
    k = AXL_PFE_DEMAND_MISS;
    if (pfl.exists(l)) k = (pfl[l] == 2'd2) ? AXL_PFE_PF_HIT : AXL_PFE_INFLIGHT_HIT;
    ev.pf.kind = k;
    ev.pf.line = l;
    ev.pf.part = part;
    ev.pf.pf_hint = hint;
    ev.src = axl_src_e'(port);
    ev.write = write;
    evq.push_back(ev);
    return k;
  endfunction

  // Sends a raw event (for the filter cases).
  task automatic raw_event(axl_lpf_event_t ev);
    evq.push_back(ev);
  endtask

  // A command to engine e, taken in the cycle after its strobe; the model follows it.
  // The bench gives a command only once the events of the engine already sent are past E2, so
  // that the model, which takes events as they are sent, agrees on the state each one meets.
  function automatic bit evt_waiting(int unsigned e);
    if (cycle < last_evt[e] + longint'(E2Lat + 1)) return 1'b1;
    foreach (evq[i]) if (eng[e].belongs(evq[i])) return 1'b1;
    return 1'b0;
  endfunction

  task automatic command(int unsigned e, axl_lpf_cmd_t c);
    @(negedge clk);
    while (evt_waiting(e)) @(negedge clk);
    #1;
    model_cfg();
    cmd_valid[e] = 1'b1;
    cmd[e] = c;
    cmd_cyc[e] = cycle;
    void'(eng[e].cmd(c, mem));
    if (trace) begin
      $display("cycle %0d: engine %0d %s mode %s sel %0d: model %s refused %s", cycle, e,
               c.op.name(), c.mode.name(), c.sel, eng[e].state.name(), eng[e].refused.name());
    end
    if (c.op inside {LPF_CMD_START, LPF_CMD_RESTORE}) m_clear(e);
    if (c.op inside {LPF_CMD_PAUSE, LPF_CMD_STOP}) quiet_from[e] = cycle;
    @(negedge clk);
    #1;
    cmd_valid[e] = 1'b0;
  endtask

  function automatic axl_lpf_cmd_t mk_cmd(axl_lpf_cmd_e op, axl_lpf_mode_e mode = LPF_MODE_RECORD,
                                          bit sel = 1'b0);
    axl_lpf_cmd_t c;
    c = '0;
    c.op = op;
    c.mode = mode;
    c.sel = sel;
    return c;
  endfunction

  // Waits until engine e is quiet for QuietCycles in a row: nothing in flight at the bench, its
  // events through E2, busy clear, no transitional state, and (replay in RUN) no entry the
  // model says it may still prefetch; then `extra` cycles more.
  function automatic bit busy_now(int unsigned e);
    return count_eng(e) != 0 || status[e].busy || e2_exp[e].size() != 0 || status[e].state inside {
        LPF_ST_PAUSING, LPF_ST_STOPPING} || (eng[e].state == LPF_ST_RUN && eng[e].pending() != 0);
  endfunction

  task automatic settle(int unsigned e, int unsigned extra = 40);
    longint t0;
    int unsigned q;
    t0 = cycle;
    q  = 0;
    wait_cycles(E2Lat + E2Slack + 2);
    while (q < QuietCycles && cycle - t0 < SettleMax) begin
      @(posedge clk);
      #1;
      q = busy_now(e) ? 0 : q + 1;
    end
    if (q < QuietCycles) begin
      fail($sformatf("engine %0d not quiet %0d cycles after the command or access", e, SettleMax));
    end
    wait_cycles(extra);
  endtask

  // The status of engine e against the model, at a quiet point.
  task automatic check_status(int unsigned e, string what);
    axl_lpf_status_t s;
    axl_ref_lpf r;
    r = eng[e];
    s = status[e];
    checks++;
    if (s.state != r.state || s.mode != r.mode || s.sel != r.sel || s.busy ||
        s.play_end != r.play_end || s.rec_ovf != r.rec_ovf || 32'(s.rec_line) != r.rec_line ||
        32'(s.rec_count) != r.rec_count || s.refused != r.refused || s.err != r.err ||
        (r.err != LPF_ERR_NONE && s.err_line != r.err_line)) begin
      fail($sformatf(
           {
             "%s: engine %0d status state %s mode %s sel %0d busy %0d play_end %0d ",
             "rec_ovf %0d rec_line %0d rec_count %0d refused %s err %s err_line %h; ",
             "model state %s mode %s sel %0d play_end %0d rec_ovf %0d rec_line %0d ",
             "rec_count %0d refused %s err %s err_line %h"
           },
           what,
           e,
           s.state.name(),
           s.mode.name(),
           s.sel,
           s.busy,
           s.play_end,
           s.rec_ovf,
           s.rec_line,
           s.rec_count,
           s.refused.name(),
           s.err.name(),
           s.err_line,
           r.state.name(),
           r.mode.name(),
           r.sel,
           r.play_end,
           r.rec_ovf,
           r.rec_line,
           r.rec_count,
           r.refused.name(),
           r.err.name(),
           r.err_line
           ));
    end
    if (r.state == LPF_ST_PAUSED && r.play_mode() && r.pos_known() &&
        (32'(s.play_line) != r.pos_line() || 32'(s.play_slot) != r.pos_slot())) begin
      fail($sformatf(
           "%s: engine %0d saved position line %0d slot %0d, model %0d %0d",
           what,
           e,
           s.play_line,
           s.play_slot,
           r.pos_line(),
           r.pos_slot()
           ));
    end
    if (r.state == LPF_ST_RUN && r.play_mode() && !s.ready) begin
      fail($sformatf("%s: engine %0d ready clear with its list loaded", what, e));
    end
    if (r.state == LPF_ST_RUN && r.play_mode() && r.pending() != 0) begin
      fail($sformatf(
           "%s: engine %0d quiet with %0d entries it may prefetch (m %0d, last %0d)",
           what,
           e,
           r.pending(),
           r.m,
           r.last_iss
           ));
    end
    if (r.state == LPF_ST_ERROR) r.wr_exp.delete();  // closed lines not sent are dropped
    if (r.wr_exp.size() != 0) begin
      fail($sformatf(
           "%s: engine %0d owes %0d list writes (next line %0d)",
           what,
           e,
           r.wr_exp.size(),
           r.wr_exp[0].n
           ));
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Configuration helpers
  // -------------------------------------------------------------------------------------------
  // Engine e bound to port `port`, window of `pages` pages from page `pg`, buffers of `len`
  // lines at b0 and b1 (byte addresses), depth d.
  task automatic bind_eng(int unsigned e, int unsigned port, logic [27:0] pg, int unsigned pages,
                          logic [AddrW-1:0] b0, logic [AddrW-1:0] b1, int unsigned len,
                          int unsigned d);
    @(negedge clk);
    cfg[e] = '0;
    cfg[e].port = PortW'(port);
    cfg[e].win_lo = pg;
    cfg[e].win_hi = pg + 28'(pages - 1);
    cfg[e].lbuf[0].base = b0;
    cfg[e].lbuf[0].len = ListLenW'(len);
    cfg[e].lbuf[1].base = b1;
    cfg[e].lbuf[1].len = ListLenW'(len);
    cfg[e].depth = DepthW'(d);
    cfg[e].alloc = 1'b1;
    cfg[e].prot = 3'(e + 1);
    model_cfg();
  endtask

  // Scratchpad: `n` ways from way 0 (the slot table as axl_fe_spm_map builds it).
  task automatic set_spm(int unsigned n);
    @(negedge clk);
    spm_way = '0;
    for (int unsigned k = 0; k < n; k++) spm_way[k] = WayW'(k);
    spm_num_ways = WayCntW'(n);
    model_cfg();
  endtask

  // -------------------------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------------------------
  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    fl.delete();
    evq.delete();
    for (int unsigned k = 0; k < NumBanks; k++) begin
      pf_out[k]  = 0;
      low_cnt[k] = 0;
    end
    evt_valid = '0;
    rsp_valid = 1'b0;
    cmd_valid = '0;
    req_hold  = 1'b0;
    pfl.delete();
    pf_done.delete();
    for (int unsigned e = 0; e < NumEngines; e++) begin
      eng[e].reset();
      e2_exp[e].delete();
      e2_cyc[e].delete();
      e2_opt[e].delete();
      drop_cyc[e].delete();
      pe_kind[e].delete();
      pe_line[e].delete();
      pe_n[e].delete();
      m_clear(e);
    end
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "dv/unit/lpf/tb_axl_lpf_t_basic.svh"
  `include "dv/unit/lpf/tb_axl_lpf_t_chase.svh"
  `include "dv/unit/lpf/tb_axl_lpf_t_errors.svh"

  task automatic run_all();
    string only;
    only = only_case;
    if (only == "" || only == "reset_values") begin
      $display("case reset_values at cycle %0d", cycle);
      t_reset_values();
    end
    if (only == "" || only == "refusals") begin
      $display("case refusals at cycle %0d", cycle);
      t_refusals();
    end
    if (only == "" || only == "filter") begin
      $display("case filter at cycle %0d", cycle);
      t_filter();
    end
    if (only == "" || only == "record_format") begin
      $display("case record_format at cycle %0d", cycle);
      t_record_format();
    end
    if (only == "" || only == "pause_record") begin
      $display("case pause_record at cycle %0d", cycle);
      t_pause_record();
    end
    if (only == "" || only == "replay_depth") begin
      $display("case replay_depth at cycle %0d", cycle);
      t_replay_depth();
    end
    if (only == "" || only == "ready") begin
      $display("case ready at cycle %0d", cycle);
      t_ready();
    end
    if (only == "" || only == "spm") begin
      $display("case spm at cycle %0d", cycle);
      t_spm();
    end
    if (only == "" || only == "save_restore") begin
      $display("case save_restore at cycle %0d", cycle);
      t_save_restore();
    end
    if (only == "" || only == "pf_answers") begin
      $display("case pf_answers at cycle %0d", cycle);
      t_pf_answers();
    end
    if (only == "" || only == "credit") begin
      $display("case credit at cycle %0d", cycle);
      t_credit();
    end
    if (only == "" || only == "errors") begin
      $display("case errors at cycle %0d", cycle);
      t_errors();
    end
    if (only == "" || only == "chase") begin
      $display("case chase at cycle %0d", cycle);
      t_chase();
    end
    if (only == "" || only == "two_engines") begin
      $display("case two_engines at cycle %0d", cycle);
      t_two_engines();
    end
    if (only == "" || only == "chase_pause") begin
      $display("case chase_pause at cycle %0d", cycle);
      t_chase_pause();
    end
    if (only == "" || only == "reset_active") begin
      $display("case reset_active at cycle %0d", cycle);
      t_reset_active();
    end
    for (int unsigned e = 0; e < NumEngines; e++) begin
      $display("engine %0d: %0d prefetches, %0d list reads, %0d list writes, %0d dropped", e,
               n_pf[e], n_rd[e], n_wr[e], n_drop[e]);
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Run
  // -------------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed) == 0) seed = 1;
    trace = $test$plusargs("lpf_trace");
    if ($value$plusargs("lpf_case=%s", only_case) == 0) only_case = "";
    void'($urandom(seed));
    mem = new(40'h0, 40'(Cfg.CacheBytes));
    for (int unsigned e = 0; e < NumEngines; e++) begin
      eng[e] = new(Cfg.NumPorts, Cfg.CacheBytes, SelW, SetW);
      quiet_from[e] = 0;
    end
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    cfg = '0;
    cmd_valid = '0;
    cmd = '0;
    csr = '0;
    csr.hash_mask[0] = 32'h5555_5555 ^ ($urandom & 32'h00ff_00ff);
    csr.hash_mask[1] = 32'haaaa_aaaa ^ ($urandom & 32'h0f0f_0000);
    csr.spm_base = {12'hf00 | 12'($urandom % 200), 28'h0} & ~40'(Cfg.CacheBytes - 1);
    csr.pf_mshr_reserve = 5'd1;
    spm_way = '0;
    spm_num_ways = '0;
    evt_valid = '0;
    evt = '0;
    for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = (MshrIdxW + 1)'(NumMshr);
    rsp_valid = 1'b0;
    rsp = '0;
    req_ready = 1'b1;
    ready_pct = 80;
    lat_lo = 8;
    lat_hi = 40;
    hold_rd = 1'b0;
    pf_resp = AXL_RESP_OKAY;
    drop_pct = 0;
    model_cfg();
    $display("tb_axl_lpf %s: %0d engines, %0d banks, seed %0d", CfgName, NumEngines, NumBanks,
             seed);
    #(2 * HalfPeriod + 1);
    do_reset(4);
    run_all();
    wait_cycles(20);
    if (only_case == "" && checks < 1000)
      fail($sformatf("only %0d checks compared anything", checks));
    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(longint'(2 * HalfPeriod) * 64'd20_000_000);
    $display("TEST FAILED: watchdog at 20,000,000 cycles");
    $finish;
  end

endmodule
