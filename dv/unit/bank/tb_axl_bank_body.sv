// Body of the bank unit testbench, shared by the per-configuration tops tb_axl_bank_gw,
// tb_axl_bank_ctl and tb_axl_bank_smoke (doc/bank.rst is the specification it checks).
//
// Stimulus: random reads (need_words the whole line or a run of words from the read's offset),
// partial and full-line allocating writes, non-allocating writes, prefetches, atomics,
// scratchpad accesses and cleans (by address, set and way, partition) over hot lines, conflict
// sets and a wide pool (tb_axl_bank_req_gen), with random backpressure on rsp, refill and wb and
// random beat timing in profiles that change every few hundred cycles; an asynchronous reset in
// the middle (+no_reset turns it off; the reference restarts from the memory); a phase with
// refill and write-back errors injected, without atomics (+no_errors turns it off); a drain, a
// flush by evictions, and directed checks: read-hit latency and throughput, clean / invalidate /
// clean-and-invalidate semantics, back-to-back atomics, an atomic miss, early restart
// (tb_axl_bank_t_restart), merged writes against arriving beats (tb_axl_bank_t_fill_merge),
// failed refills (tb_axl_bank_t_fill_err).
// Memory side (tb_axl_bank_mem.svh): a DRAM model that snapshots a line at the refill handshake
// and returns it on the fill beat interface in WRAP order from the critical beat, after a random
// latency, with random gaps between the beats of a refill and between refills, idle cycles,
// beats of different refills interleaved or refills returned whole in order, and in the error
// phase SLVERR or DECERR on one to all beats of a refill; it applies write-backs with their strobes
// at the wb handshake and acknowledges them after a random latency in any order. Applying a
// write-back at its handshake and reading a refill at its handshake is the order the memory-side
// manager guarantees (a refill waits for the B of every earlier write-back of its line). No beat
// carries poison here (tb_axl_bank_ecc_body has the poison checks).
// Checks: every read (its need_words), atomic and scratchpad response against byte-accurate
// reference memories updated at the acceptance of each write or atomic (requests to one line are
// performed in arrival order, so a read returns exactly the writes accepted before it;
// tb_axl_bank_amo_ref computes atomics); one response per request with its source, tag and op;
// writes and cleans answered OKAY, DECERR for a scratchpad way that is not one; error responses
// only for lines whose refill was answered with that error; a read answered before the last
// beat of its line's refill is the only one of that refill, has the refill's critical offset,
// was accepted before the refill, comes after the beats of its need_words and carries the
// response merged over the beats before it (secondary targets are answered after the FILL);
// memory-side rules (bank index, MSHR and write-back index ranges and reuse, no two outstanding
// refills or write-backs of one line, critical offset, partial strobes only for writes around
// the cache and failed fills); handshake stability and valids independent of readies; error
// records, write observations, idle_o, mshr_free_o, the reset sweep length; the DRAM equal to
// the reference after the flush; no deadlock (no request unanswered for StallLimit cycles) and
// no lost target (each request answered within ReqLimit cycles of its acceptance); the stimulus
// reached every observation point of the bank except the scrubber and ECC ones, and interleaved
// beats.
`include "dv/unit/bank/tb_axl_bank_line_mem.svh"
`include "dv/unit/bank/tb_axl_bank_req_gen.svh"
`include "dv/unit/bank/tb_axl_bank_amo_ref.svh"

module tb_axl_bank_body #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration under test
    parameter int unsigned BankIdx = 0,  // bank index of the instance
    parameter string CfgName = "gateway"  // name printed in the log
);

  import axl_pkg::*;

  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned Sets = cfg_sets(Cfg);
  localparam int unsigned SetW = cfg_set_w(Cfg);
  localparam int unsigned SelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumWbOut = cfg_wb_out(Cfg);  // write-backs outstanding (records)
  localparam int unsigned NumTags = 2 ** ReqTagW;
  localparam int unsigned NumSrcKeys = 8;  // axl_src_e values
  localparam time HalfPeriod = 5;
  localparam longint StallLimit = 20000;  // cycles without a response while one is owed
  localparam longint ErrSlack = 400;  // cycles a read may arrive after the failed fill it joins
  localparam int unsigned HitLatency = 5;  // req_i handshake to rsp_valid_o of a read hit
  localparam int unsigned BurstReads = 16;  // back-to-back read hits of the throughput check
  localparam int unsigned AmoBurst = 16;  // back-to-back atomics to one line
  localparam longint AmoPeriodMax = 2 * (longint'(AmoBurst) - 1);  // one atomic per two cycles
  localparam int unsigned MaxErrors = 20;  // failed checks before the run stops
  localparam int unsigned WaitBound = 20;  // cycles: a hit behind a waiting request
  // Early restart: a read miss is answered no sooner than CritLatMin cycles after the cycle in
  // which the beat of its last needed word is on fill_beat_i (it cannot use a beat before taking
  // it) and, on a quiet bank, no later than CritLatMax cycles after it: the beat is written into
  // the line buffer at the end of that cycle, the CRIT is requested from flops and issued at S1 in
  // the next cycle and answers at S5, on rsp_valid_o five cycles after its S1 as a read hit is
  // (doc/bank.rst, MSHR file "Critical beat first"; architecture, "Read-miss latency").
  localparam int unsigned CritLatMin = 1;
  localparam int unsigned CritLatMax = 6;
  localparam longint ReqLimit = StallLimit;  // cycles any one request may wait for its answer
  // Reset sweep: one {set, way} per cycle, req_ready_o in the cycle after the last write.
  localparam int unsigned SweepCycles = Sets * Ways + 1;
  localparam int unsigned SweepSlack = 1;  // how this testbench counts the cycles

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [LineBits-1:0] data_t;

  // A request accepted by the bank and not yet answered.
  typedef struct {
    axl_op_e op;
    line_t line;
    data_t exp;  // reads: the reference line at acceptance
    longint t_acc;
    bit timed;  // directed latency check: record the latency of the response
    bit spm_decerr;  // scratchpad access of a way that is not scratchpad: DECERR
    bit setway;  // maintenance by set and way
    bit chk_ex;  // exclusive READ or WRITE: rsp.exokay must equal ex_exp
    bit ex_exp;
    bit chk_drop;  // directed prefetch: rsp.pf_drop must equal drop_exp
    bit drop_exp;
    int unsigned bound;  // directed wait-table check: answered within this many cycles (0: none)
    logic [WordsPerLine-1:0] need;  // READ: need_words, the words whose data is checked
    logic [OffW-1:0] off;  // byte offset of the request
    bit late;  // the per-request watchdog reported it
    longint rf_t;  // handshake of the refill of its line outstanding at acceptance, or -1
  } pend_t;

  // A response, logged for the directed checks.
  typedef struct {
    axl_op_e         op;
    line_t           line;
    logic [OffW-1:0] off;
    axl_resp_e       resp;
    longint          t_acc;
    longint          t_rsp;
  } rsp_log_t;

  // A write-back acknowledged with an error: the responses it allows to the clean that pushed it.
  typedef struct {
    line_t     line;
    axl_resp_e resp;
    longint    t_wb;   // wb_o handshake
    longint    t_ack;  // acknowledgement
  } ack_err_t;

  // An outstanding refill or write-back, for index reuse and the idle check.
  typedef struct {
    line_t  line;
    longint t;
  } out_rec_t;

  // A fill answered with an error, for the error responses it allows.
  typedef struct {
    line_t     line;
    axl_resp_e resp;
    longint    t;
  } err_fill_t;

  // -------------------------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------------------------
  `include "dv/unit/bank/tb_axl_bank_dut.svh"
  `include "dv/unit/bank/tb_axl_bank_mem.svh"

  // -------------------------------------------------------------------------------------------
  // Testbench state
  // -------------------------------------------------------------------------------------------
  tb_axl_bank_line_mem ref_mem;  // reference: every write at its acceptance
  tb_axl_bank_line_mem dram;  // memory behind the bank
  tb_axl_bank_req_gen gen;

  longint cycle;
  int unsigned errors;
  bit swept;  // reset sweep finished (req_ready seen)

  // Requester side
  pend_t pend[int unsigned];  // key: {src, tag}
  int unsigned free_tags[NumSrcKeys][$];
  bit holding;  // a request is on req_i and not yet accepted
  axl_req_t cur_req;
  bit cur_timed;
  axl_req_t dir_q[$];  // directed requests (tag assigned when driven), before random ones
  bit dir_timed;  // directed requests are latency-checked
  bit gen_on;  // random requests enabled
  longint gen_target;  // random requests to issue in all
  longint gen_issued;
  longint last_progress;
  int unsigned wr_acc[line_t];
  int unsigned wr_obs_cnt[line_t];
  int unsigned opt_acc[line_t];  // atomics and scratchpad writes: may be observed as writes
  data_t spm_mem[int unsigned];
  line_t wb_log[$];  // write-back and refill lines, for the directed maintenance checks
  int unsigned wb_partial_log;
  logic [LineBytes-1:0] wb_strb_log[$];  // strobes and data of the write-backs of wb_log
  data_t wb_data_log[$];
  longint last_acc_t;  // acceptance of the last request
  line_t refill_log[$];  // scratchpad lines by {set, way}; never written: zero
  logic [LineBytes-1:0] offs[line_t];  // byte offsets of the requests accepted per line
  bit partial_ok[line_t];  // lines that may be written back with partial strobes

  // Memory side
  out_rec_t refill_out[int];  // by MSHR index
  int unsigned refill_lines[line_t];
  int unsigned rf_mshr_of[line_t];  // MSHR of the outstanding refill of a line
  bit trace_on;  // +trace_line=<hex>: refills and answers of that line are printed
  line_t trace_l;
  int unsigned rf_early[int unsigned];  // reads answered before the last beat, by MSHR
  longint n_early;  // reads answered before the last beat of their line's refill
  // Directed checks on a quiet bank without response backpressure: a read answered before the
  // last beat of its line's refill and accepted before that refill is the primary target,
  // checked by check_early. (In random traffic such a read may also be a hit whose response the
  // backpressure on rsp held until the line had been evicted and missed again.)
  bit strict_early;
  bit log_rsp;  // directed checks: responses are logged in rsp_log
  rsp_log_t rsp_log[$];
  // Completed refills of a line, oldest first: those that a read still outstanding, or a later
  // one, may have been the primary target of (pruned at each completion, rf_hist_push).
  bm_rf_t rf_hist[line_t][$];
  out_rec_t wb_out[int];  // by write-back index
  int unsigned wb_lines[line_t];
  err_fill_t err_fills[$];
  int unsigned exp_err[line_t];  // write-back errors not yet reported
  ack_err_t ack_errs[$];  // write-backs acknowledged with an error
  longint last_ack_t[line_t];  // last acknowledgement of a write-back of the line
  axl_resp_e last_ack_resp[line_t];
  axl_rsp_t last_rsp;  // the last response, for the directed checks
  longint last_rsp_t;
  // Exclusive reservations of the reference: line by (src, slot) (architecture, "Exclusive
  // accesses"). Requests of the directed checks commit in arrival order.
  line_t resv[int unsigned];
  int unsigned cur_bound;  // bound of the directed request on req_i
  int unsigned dir_bound;  // bound given to the directed requests driven from now
  bit dir_keep_src;  // directed requests keep the source the check gave them
  bit dir_drop_chk;  // directed prefetches are checked against dir_drop_exp
  bit dir_drop_exp;
  bit cur_drop_chk;
  bit cur_drop_exp;

  // Profile: percentages and latencies of the current phase
  int unsigned req_pct;
  int unsigned rsp_pct;
  int unsigned refill_pct;
  int unsigned wb_pct;
  int unsigned ack_lat_lo;
  int unsigned ack_lat_hi;
  int unsigned fill_err_pct;
  int unsigned wb_err_pct;
  int unsigned out_limit;  // outstanding requests per requester

  // Stability of the bank's valid outputs
  bit rsp_hold;
  axl_rsp_t rsp_prev;
  bit refill_hold;
  axl_refill_req_t refill_prev;
  bit wb_hold;
  axl_wb_req_t wb_prev;

  // Statistics
  longint n_req;
  longint n_rd_checked;
  longint n_rd_err;
  longint n_wr;
  longint n_pf;
  longint n_amo;
  longint n_amo_checked;
  longint n_spm;
  longint n_spm_decerr;
  longint n_maint;
  longint n_refill;
  longint n_fill;
  longint n_fill_err;
  longint n_wb;
  longint n_wb_err;
  longint n_err_rec;
  longint n_wr_obs;
  longint n_resets;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned n_timed;
  int unsigned n_timed_acc;
  longint timed_first_acc;
  longint timed_last_acc;
  longint timed_first_rsp;
  longint timed_last_rsp;

  // A failed check is counted and printed; the run goes on (up to MaxErrors) so that one run
  // reports every kind of failure, and ends with TEST FAILED.
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the byte offset is not part of the line address
  function automatic int unsigned spm_key(axl_req_t r);
    return (32'(r.addr[OffW+SelW+:SetW]) << WayW) | 32'(r.way);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // -------------------------------------------------------------------------------------------
  // Observation-point counters (coverage of the stimulus; doc/bank.rst "Observation points")
  // -------------------------------------------------------------------------------------------
  localparam int unsigned NumObs = 22;
  localparam string ObsName[NumObs] = '{
      "rd_hit",
      "wr_hit",
      "miss",
      "merge",
      "evict",
      "wb_around",
      "fill",
      "fill_err",
      "replay",
      "replay_wait",
      "wmb_fwd",
      "wmb_drain",
      "wb_wait",
      "wb_send",
      "amo",
      "amo_fwd",
      "amo_miss",
      "amo_cmp_eq",
      "spm",
      "spm_decerr",
      "maint",
      "maint_wb"
  };
  longint obs_cnt[NumObs];
  logic [NumObs-1:0] obs_vec;
  assign obs_vec = {
    u_dut.obs_maint_wb,
    u_dut.obs_maint,
    u_dut.obs_spm_decerr,
    u_dut.obs_spm,
    u_dut.obs_amo_cmp_eq,
    u_dut.obs_amo_miss,
    u_dut.obs_amo_fwd,
    u_dut.obs_amo,
    u_dut.obs_wb_send,
    u_dut.obs_wb_wait,
    u_dut.obs_wmb_drain,
    u_dut.obs_wmb_fwd,
    u_dut.obs_replay_wait,
    u_dut.obs_replay,
    u_dut.obs_fill_err,
    u_dut.obs_fill,
    u_dut.obs_wb_around,
    u_dut.obs_evict,
    u_dut.obs_merge,
    u_dut.obs_miss,
    u_dut.obs_wr_hit,
    u_dut.obs_rd_hit
  };

  // -------------------------------------------------------------------------------------------
  // Profiles
  // -------------------------------------------------------------------------------------------
  function automatic int unsigned pick_pct();
    case ($urandom_range(
        7
    ))
      0, 1, 2: return 100;
      3: return 80;
      4: return 50;
      5: return 25;
      6: return 10;
      default: return 3;
    endcase
  endfunction

  function automatic void pick_lat(output int unsigned lo, output int unsigned hi);
    case ($urandom_range(
        3
    ))
      0: begin
        lo = 1;
        hi = 3;
      end
      1: begin
        lo = 2;
        hi = 20;
      end
      2: begin
        lo = 10;
        hi = 80;
      end
      default: begin
        lo = 40;
        hi = 160;
      end
    endcase
  endfunction

  // Cycles between two beats of one refill.
  function automatic void pick_gap(output int unsigned lo, output int unsigned hi);
    case ($urandom_range(
        3
    ))
      0, 1: begin
        lo = 0;
        hi = 0;
      end
      2: begin
        lo = 0;
        hi = 3;
      end
      default: begin
        lo = 2;
        hi = 30;
      end
    endcase
  endfunction

  function automatic void new_profile();
    req_pct = ($urandom_range(3) == 0) ? 30 : 100;
    rsp_pct = pick_pct();
    refill_pct = pick_pct();
    wb_pct = pick_pct();
    ack_pct = pick_pct();
    pick_lat(bm_first_lo, bm_first_hi);
    pick_gap(bm_gap_lo, bm_gap_hi);
    pick_gap(bm_between_lo, bm_between_hi);
    bm_idle_pct = ($urandom_range(2) == 0) ? $urandom_range(60) : 0;
    bm_interleave = ($urandom_range(3) != 0);
    bm_hold = 1'b0;
    pick_lat(ack_lat_lo, ack_lat_hi);
    out_limit = ($urandom_range(3) == 0) ? 4 : 24;
    case ($urandom_range(
        4
    ))
      0: gen.set_mix(70, 10, 5, 10, 5);  // read heavy
      1: gen.set_mix(20, 40, 15, 20, 5);  // write heavy
      2: gen.set_mix(40, 10, 30, 15, 5);  // full-line writes
      default: gen.set_mix(45, 20, 10, 17, 8);
    endcase
    gen.hot_pct = $urandom_range(60, 10);
    gen.conflict_pct = $urandom_range(80 - gen.hot_pct, 20);
  endfunction

  function automatic void quiet_profile();
    req_pct = 100;
    rsp_pct = 100;
    refill_pct = 100;
    wb_pct = 100;
    ack_pct = 100;
    bm_first_lo = 1;
    bm_first_hi = 8;
    bm_gap_lo = 0;
    bm_gap_hi = 0;
    bm_between_lo = 0;
    bm_between_hi = 0;
    bm_idle_pct = 0;
    bm_interleave = 1'b1;
    bm_hold = 1'b0;
    ack_lat_lo = 1;
    ack_lat_hi = 8;
    out_limit = 60;
    fill_err_pct = 0;
    wb_err_pct = 0;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Driving, on the falling edge
  // -------------------------------------------------------------------------------------------
  function automatic bit take_tag(axl_src_e src, output logic [ReqTagW-1:0] tag);
    int unsigned i;
    if (unsigned'(free_tags[src].size()) <= NumTags - out_limit) return 1'b0;
    i   = $urandom_range(unsigned'(free_tags[src].size()) - 1);
    tag = ReqTagW'(free_tags[src][i]);
    free_tags[src].delete(i);
    return 1'b1;
  endfunction

  // Fields that depend on the testbench state: the bank of set/way and scratchpad requests, and
  // for half of the compare-and-swaps a compare value equal to the memory (the reference does
  // not change between now and the acceptance, since requests enter one at a time).
  function automatic void finish_req(ref axl_req_t r);
    if (r.setway || r.op == AXL_OP_SPM_READ || r.op == AXL_OP_SPM_WRITE) begin
      r.bank_valid = 1'b1;
      r.bank = BankW'(BankIdx);
    end
    if (r.op == AXL_OP_ATOMIC && r.amo_op == AXL_AMO_CMP && $urandom_range(1) == 0) begin
      data_t cur;
      int unsigned off;
      cur = ref_mem.read(line_of(r.addr));
      off = 32'(r.addr[OffW-1:0]);
      for (int unsigned i = 0; i < (32'd1 << r.amo_size); i++) begin
        r.amo_cmp[8*((off%8)+i)+:8] = cur[8*(off+i)+:8];
      end
    end
  endfunction

  function automatic void drive_req();
    if (!holding && dir_q.size() > 0) begin
      logic [ReqTagW-1:0] tag;
      axl_src_e src;
      // Maintenance, prefetch and exclusive requests keep the source the check gave them.
      src = (dir_q[0].src == AXL_SRC_MAINT || dir_q[0].src == AXL_SRC_PF || dir_q[0].excl ||
             dir_keep_src) ?
          dir_q[0].src : axl_src_e'($urandom_range(Cfg.NumPorts - 1));
      if (take_tag(src, tag)) begin
        cur_req = dir_q.pop_front();
        cur_req.src = src;
        cur_req.tag = tag;
        cur_timed = dir_timed;
        cur_bound = dir_bound;
        cur_drop_chk = dir_drop_chk;
        cur_drop_exp = dir_drop_exp;
        holding = 1'b1;
      end
    end else if (!holding && gen_on && gen_issued < gen_target && $urandom_range(
            99
        ) < req_pct) begin
      logic [ReqTagW-1:0] tag;
      axl_src_e src;
      tb_axl_bank_req_gen::gen_kind_e kind;
      kind = gen.pick_kind();
      if (kind == tb_axl_bank_req_gen::GEN_PREFETCH) src = AXL_SRC_PF;
      else if (kind == tb_axl_bank_req_gen::GEN_MAINT) src = AXL_SRC_MAINT;
      else src = axl_src_e'($urandom_range(Cfg.NumPorts - 1));
      if (take_tag(src, tag)) begin
        cur_req = gen.make_req(kind, gen.pick_line(), src, tag);
        finish_req(cur_req);
        cur_timed = 1'b0;
        cur_bound = 0;
        cur_drop_chk = 1'b0;
        holding = 1'b1;
        gen_issued++;
      end
    end
    req_valid = holding;
    req = cur_req;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Checking, after the inputs of the cycle have settled
  // -------------------------------------------------------------------------------------------
  function automatic axl_resp_e pick_err_resp();
    return ($urandom_range(1) == 0) ? AXL_RESP_SLVERR : AXL_RESP_DECERR;
  endfunction

  function automatic void on_wb_ack();
    if (!wb_out.exists(int'(ack_cur.wb))) begin
      fail($sformatf("testbench: ack of write-back %0d not outstanding", ack_cur.wb));
      return;
    end
    wb_lines[wb_out[int'(ack_cur.wb)].line]--;
    last_ack_t[ack_cur.line] = cycle;
    last_ack_resp[ack_cur.line] = ack_cur.resp;
    if (ack_cur.resp != AXL_RESP_OKAY) begin
      ack_errs.push_back('{line: ack_cur.line, resp: ack_cur.resp,
                         t_wb: wb_out[int'(ack_cur.wb)].t, t_ack: cycle});
    end
    wb_out.delete(int'(ack_cur.wb));
    if (ack_cur.resp != AXL_RESP_OKAY) begin
      if (!exp_err.exists(ack_cur.line)) exp_err[ack_cur.line] = 0;
      exp_err[ack_cur.line]++;
    end
  endfunction

  function automatic void on_wb();
    ack_rec_t a;
    line_t l;
    l = wb.line;
    wb_log.push_back(l);
    wb_strb_log.push_back(wb.strb);
    wb_data_log.push_back(wb.data);
    if (wb.strb != '1) wb_partial_log++;
    if (32'(wb.bank) != BankIdx) fail($sformatf("wb_o.bank %0d, bank is %0d", wb.bank, BankIdx));
    if (32'(wb.wb) >= NumWbOut) begin
      fail($sformatf("wb_o.wb %0d beyond %0d records", wb.wb, NumWbOut));
    end
    if (wb_out.exists(int'(wb.wb))) begin
      fail($sformatf("write-back entry %0d handed over again before its acknowledgement", wb.wb));
    end
    if (wb_lines.exists(l) && wb_lines[l] > 0) begin
      fail($sformatf("second write-back of line %h while one is outstanding", l));
    end
    if (refill_lines.exists(l) && refill_lines[l] > 0) begin
      fail($sformatf("write-back of line %h while its refill is outstanding", l));
    end
    // Victims carry the whole line; only a non-allocating write or the pending bytes of a
    // failed fill carry partial strobes.
    if (wb.strb != '1 && !partial_ok.exists(l)) begin
      fail($sformatf(
           "write-back of line %h with strobes %h: no write around or failed fill", l, wb.strb));
    end
    dram.write(l, wb.data, wb.strb);
    wb_out[int'(wb.wb)] = '{line: l, t: cycle};
    if (!wb_lines.exists(l)) wb_lines[l] = 0;
    wb_lines[l]++;
    a.wb   = wb.wb;
    a.line = l;
    a.resp = ($urandom_range(99) < wb_err_pct) ? pick_err_resp() : AXL_RESP_OKAY;
    a.due  = cycle + longint'($urandom_range(ack_lat_hi, ack_lat_lo));
    if (a.resp != AXL_RESP_OKAY) n_wb_err++;
    ack_q.push_back(a);
    n_wb++;
  endfunction

  function automatic void on_refill();
    line_t l;
    bit bad;
    l = line_of(refill.addr);
    if (32'(refill.bank) != BankIdx) begin
      fail($sformatf("refill_o.bank %0d, bank is %0d", refill.bank, BankIdx));
    end
    if (32'(refill.mshr) >= NumMshr) begin
      fail($sformatf("refill_o.mshr %0d beyond %0d entries", refill.mshr, NumMshr));
    end
    if (refill_out.exists(int'(refill.mshr))) begin
      fail($sformatf("refill from MSHR %0d before the fill of its previous refill", refill.mshr));
    end
    if (refill_lines.exists(l) && refill_lines[l] > 0) begin
      fail($sformatf("second refill of line %h while one is outstanding", l));
    end
    if (!offs.exists(l) || !offs[l][refill.addr[OffW-1:0]]) begin
      fail($sformatf(
           "refill of line %h at offset %0d: no request to it had that offset",
           l,
           refill.addr[OffW-1:0]
           ));
    end
    bad = $urandom_range(99) < fill_err_pct;
    bm_start(refill.mshr, l, refill.addr[OffW-1:0], dram.read(l), '0, bad);
    if (trace_on && l == trace_l) begin
      $display("trace: cycle %0d: refill of line %h offset %0d MSHR %0d, beat responses%s", cycle,
               l, refill.addr[OffW-1:0], refill.mshr, rf_resp_str_all(bm_act[32'(refill.mshr)]));
    end
    rf_early[32'(refill.mshr)] = 0;
    rf_mshr_of[l] = 32'(refill.mshr);
    refill_out[int'(refill.mshr)] = '{line: l, t: cycle};
    if (!refill_lines.exists(l)) refill_lines[l] = 0;
    refill_lines[l]++;
    n_refill++;
    refill_log.push_back(l);
  endfunction

  function automatic string rf_resp_str_all(bm_rf_t r);
    string t;
    t = "";
    for (int unsigned i = 0; i < MemBeats; i++) t = {t, " ", r.rresp[i].name()};
    return t;
  endfunction

  // The last beat of a refill was sent in this cycle.
  function automatic void on_fill(bm_rf_t r);
    if (trace_on && r.line == trace_l) begin
      $display("trace: cycle %0d: last beat of the refill of line %h (MSHR %0d), response %s",
               cycle, r.line, r.mshr, r.merged.name());
    end
    refill_lines[r.line]--;
    refill_out.delete(int'(r.mshr));
    rf_mshr_of.delete(r.line);
    rf_hist_push(r);
    if (r.merged != AXL_RESP_OKAY) begin
      err_fills.push_back('{line: r.line, resp: r.merged, t: cycle});
      partial_ok[r.line] = 1'b1;
      n_fill_err++;
    end
    n_fill++;
  endfunction

  // The refill of MSHR `m` whose beats are outstanding or whose last beat was sent in this cycle.
  function automatic bit rf_find(int unsigned m, output bm_rf_t r);
    if (bm_act.exists(m)) begin
      r = bm_act[m];
      return 1'b1;
    end
    foreach (bm_done[i]) begin
      if (32'(bm_done[i].mshr) == m) begin
        r = bm_done[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A read of a line whose refill is outstanding, answered before (or in the cycle of) that
  // refill's last beat: only the primary read target may be answered so (early restart; the
  // secondary targets are answered after the FILL), with its offset at the critical byte of the
  // refill, once every beat holding a needed word has arrived, and with the response merged over
  // the beats up to the answer. Returns 1 when its data is to be checked.
  function automatic bit check_early(pend_t p);
    bm_rf_t r;
    int unsigned m;
    logic [MemBeats-1:0] nb;
    int unsigned k_need;
    bit ok;
    m = rf_mshr_of[p.line];
    if (!rf_find(m, r)) begin
      fail($sformatf("testbench: no beat record of MSHR %0d (line %h)", m, p.line));
      return 1'b0;
    end
    if (rf_early[m] != 0) begin
      fail($sformatf(
           "second read of line %h answered before the last beat of its refill (MSHR %0d): %s",
           p.line,
           m,
           "secondary targets are answered after the FILL"
           ));
    end
    rf_early[m]++;
    if (p.off != r.off || p.t_acc >= r.t_ref) begin
      fail($sformatf(
           "read of line %h (offset %0d, accepted at %0d) answered before the last beat of a %s",
           p.line,
           p.off,
           p.t_acc,
           $sformatf(
               "refill at offset %0d handed over at %0d: it is not the primary target",
               r.off,
               r.t_ref
           )
           ));
    end
    nb = bm_beats_of(p.need);
    k_need = 0;
    for (int unsigned i = 0; i < MemBeats; i++) begin
      int unsigned pos;
      pos = (r.crit + i) % MemBeats;
      if (nb[pos]) begin
        k_need = i;
        if (r.t_pos[pos] < 0 || cycle - r.t_pos[pos] < longint'(CritLatMin)) begin
          fail($sformatf(
               "read of line %h (needed words %b) answered at cycle %0d, beat %0d arrived at %0d",
               p.line,
               p.need,
               cycle,
               pos,
               r.t_pos[pos]
               ));
        end
      end
    end
    // The response: merged over the beats up to the last needed one, or over more beats that
    // had arrived before the answer.
    ok = 1'b0;
    begin
      axl_resp_e mr;
      mr = AXL_RESP_OKAY;
      for (int unsigned i = 0; i < MemBeats; i++) begin
        if (r.t_pos[(r.crit+i)%MemBeats] < 0 || r.t_pos[(r.crit+i)%MemBeats] >= cycle) break;
        mr = bm_merge(mr, r.rresp[i]);
        if (i >= k_need && mr == rsp.resp) ok = 1'b1;
      end
    end
    if (!ok) begin
      fail($sformatf(
           "read of line %h answered %s before the last beat; the beats up to it answered %s",
           p.line,
           rsp.resp.name(),
           rf_resp_str(
               r
           )
           ));
    end
    return ok && rsp.resp == AXL_RESP_OKAY;
  endfunction

  // `resp` is the response merged over the first beats of refill `r` that arrived before this
  // cycle (an early answer of its primary read).
  function automatic bit prefix_resp_ok(bm_rf_t r, axl_resp_e resp);
    axl_resp_e mr;
    mr = AXL_RESP_OKAY;
    for (int unsigned i = 0; i < MemBeats; i++) begin
      if (r.t_pos[(r.crit+i)%MemBeats] < 0 || r.t_pos[(r.crit+i)%MemBeats] >= cycle) break;
      mr = bm_merge(mr, r.rresp[i]);
      if (mr == resp) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keeps completed refill `r` of its line. A read is the primary target of at most one refill
  // of its line handed over after its acceptance; refills handed over no later than the
  // acceptance of every read of the line still outstanding can be no such read's, nor a later
  // one's, and are dropped.
  function automatic void rf_hist_push(bm_rf_t r);
    longint t_min;
    t_min = cycle;
    foreach (pend[k]) begin
      if (pend[k].op == AXL_OP_READ && pend[k].line == r.line && pend[k].t_acc < t_min) begin
        t_min = pend[k].t_acc;
      end
    end
    if (!rf_hist.exists(r.line)) rf_hist[r.line] = {};
    while (rf_hist[r.line].size() > 0 && rf_hist[r.line][0].t_ref <= t_min) begin
      void'(rf_hist[r.line].pop_front());
    end
    rf_hist[r.line].push_back(r);
  endfunction

  // An error answer of a read that may be the primary of a refill of its line, answered from its
  // needed beats with the response merged up to them (doc/bank.rst, "MSHR file": the
  // CRIT answers with the response of the beats arrived). The read is the primary of one refill
  // of its line handed over after its acceptance: the one outstanding now (`r`, when `out`), or
  // one completed since its acceptance, whose CRIT answer the response backpressure may have
  // held past its last beat and past newer refills of the line (a prefetch or a read allocated
  // after a failed fill). The bench does not see which MSHR a read allocated, so each of those
  // refills is tried, in order.
  function automatic bit early_err_ok(pend_t p, bit out, bm_rf_t r);
    if (out && p.t_acc < r.t_ref && prefix_resp_ok(r, rsp.resp)) return 1'b1;
    if (!rf_hist.exists(p.line)) return 1'b0;
    foreach (rf_hist[p.line][i]) begin
      if (p.t_acc < rf_hist[p.line][i].t_ref && prefix_resp_ok(rf_hist[p.line][i], rsp.resp)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string rf_resp_str(bm_rf_t r);
    string t;
    t = "";
    for (int unsigned i = 0; i < r.sent; i++) t = {t, " ", r.rresp[i].name()};
    return t;
  endfunction

  function automatic void on_req();
    pend_t p;
    int unsigned k;
    line_t l;
    l = line_of(req.addr);
    k = key_of(req.src, req.tag);
    if (pend.exists(k))
      fail($sformatf("testbench: tag %0d of source %0d reused", req.tag, req.src));
    p.op = req.op;
    p.line = l;
    p.t_acc = cycle;
    p.timed = cur_timed;
    p.exp = '0;
    p.spm_decerr = 1'b0;
    p.setway = req.setway;
    p.chk_ex = 1'b0;
    p.ex_exp = 1'b0;
    p.chk_drop = cur_drop_chk && req.op == AXL_OP_PREFETCH;
    p.drop_exp = cur_drop_exp;
    p.bound = cur_bound;
    // need_words zero counts as the whole line (architecture, "Unit boundaries").
    p.need = (req.need_words == '0) ? '1 : req.need_words;
    p.off = req.addr[OffW-1:0];
    p.late = 1'b0;
    p.rf_t = -1;
    if (rf_mshr_of.exists(l)) begin
      bm_rf_t r;
      if (rf_find(rf_mshr_of[l], r)) p.rf_t = r.t_ref;
    end
    if (req.excl && (req.op == AXL_OP_READ || req.op == AXL_OP_WRITE)) begin
      int unsigned rk;
      rk = 32'(req.src) * 8 + 32'(req.excl_slot);
      p.chk_ex = 1'b1;
      if (req.op == AXL_OP_READ) begin
        p.ex_exp = 1'b1;
        resv[rk] = l;
      end else begin
        p.ex_exp = resv.exists(rk) && resv[rk] == l;
      end
    end
    // A committed write of the line (a passing exclusive one too) clears every reservation of
    // it; a failing exclusive write changes nothing.
    if ((req.op == AXL_OP_WRITE && (!req.excl || p.ex_exp)) || req.op == AXL_OP_ATOMIC ||
        req.op == AXL_OP_SPM_WRITE) begin
      int unsigned ks[$];
      foreach (resv[rk]) if (resv[rk] == l) ks.push_back(rk);
      foreach (ks[i]) resv.delete(ks[i]);
    end
    if (req.op == AXL_OP_WRITE && req.excl && !p.ex_exp) begin
      n_wr++;
    end else if (req.op == AXL_OP_WRITE) begin
      ref_mem.write(l, req.wdata, req.wstrb);
      if (!wr_acc.exists(l)) wr_acc[l] = 0;
      wr_acc[l]++;
      n_wr++;
      if (!req.alloc) partial_ok[l] = 1'b1;
    end else if (req.op == AXL_OP_READ) begin
      p.exp = ref_mem.read(l);
    end else if (req.op == AXL_OP_ATOMIC) begin
      // Answered with the old line; the result is in the line for every later request.
      p.exp = ref_mem.read(l);
      ref_mem.write(l, tb_axl_bank_amo_ref::apply(req, p.exp), '1);
      if (!opt_acc.exists(l)) opt_acc[l] = 0;
      opt_acc[l]++;
      n_amo++;
    end else if (req.op == AXL_OP_SPM_READ || req.op == AXL_OP_SPM_WRITE) begin
      int unsigned sk;
      sk = spm_key(req);
      p.spm_decerr = (32'(req.way) >= Ways) || !csr.spm_ways[req.way];
      if (!p.spm_decerr) begin
        if (!spm_mem.exists(sk)) spm_mem[sk] = '0;
        if (req.op == AXL_OP_SPM_WRITE) begin
          for (int unsigned by = 0; by < LineBytes; by++) begin
            if (req.wstrb[by]) spm_mem[sk][8*by+:8] = req.wdata[8*by+:8];
          end
        end
        p.exp = spm_mem[sk];
      end
      if (req.op == AXL_OP_SPM_WRITE) begin
        if (!opt_acc.exists(l)) opt_acc[l] = 0;
        opt_acc[l]++;
      end
      n_spm++;
    end else if (req.op == AXL_OP_PREFETCH) begin
      n_pf++;
    end else begin
      n_maint++;
    end
    if (!offs.exists(l)) offs[l] = '0;
    offs[l][req.addr[OffW-1:0]] = 1'b1;
    pend[k] = p;
    holding = 1'b0;
    last_acc_t = cycle;
    n_req++;
    if (cur_timed) begin
      if (n_timed_acc == 0) timed_first_acc = cycle;
      timed_last_acc = cycle;
      n_timed_acc++;
    end
  endfunction

  // An error response of a read or prefetch of `l` accepted at `t_acc` is allowed only when a
  // fill of that line was answered with the same error while the request could have joined it.
  function automatic bit err_allowed(line_t l, longint t_acc, axl_resp_e resp);
    foreach (err_fills[i]) begin
      if (err_fills[i].line == l && err_fills[i].resp == resp && err_fills[i].t + ErrSlack >= t_acc)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit mnt_err_allowed(pend_t p, axl_resp_e resp);
    foreach (ack_errs[i]) begin
      if (ack_errs[i].resp != resp || ack_errs[i].t_wb < p.t_acc || ack_errs[i].t_ack > cycle)
        continue;
      if (p.op == AXL_OP_SYNC) return 1'b1;
      if (p.setway ? gen.set_of(
              ack_errs[i].line
          ) == gen.set_of(
              p.line
          ) : ack_errs[i].line == p.line)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [7:0] init_byte(line_t l, int unsigned by);
    data_t d;
    d = tb_axl_bank_line_mem::init_line(l);
    return d[8*by+:8];
  endfunction

  // Lines equal in the 64-bit words of `need`.
  function automatic bit need_eq(data_t a, data_t b, logic [WordsPerLine-1:0] need);
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      if (need[w] && a[64*w+:64] !== b[64*w+:64]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void report_data(pend_t p, data_t got);
    int unsigned shown;
    data_t mem_now;
    mem_now = dram.read(p.line);
    shown   = 0;
    fail($sformatf(
         "read of line %h (src %0d tag %0d, accepted at cycle %0d): data mismatch",
         p.line,
         rsp.src,
         rsp.tag,
         p.t_acc
         ));
    for (int unsigned by = 0; by < LineBytes && shown < 8; by++) begin
      if ((p.op != AXL_OP_READ || p.need[by/8]) && got[8*by+:8] !== p.exp[8*by+:8]) begin
        $display("  byte %2d: got %h expected %h (memory now %h, initial %h)", by, got[8*by+:8],
                 p.exp[8*by+:8], mem_now[8*by+:8], init_byte(p.line, by));
        shown++;
      end
    end
  endfunction

  function automatic void on_rsp();
    pend_t p;
    int unsigned k;
    k = key_of(rsp.src, rsp.tag);
    if (!pend.exists(k)) begin
      fail($sformatf(
           "response to source %0d tag %0d op %s with no request outstanding",
           rsp.src,
           rsp.tag,
           rsp.op.name()
           ));
      return;
    end
    p = pend[k];
    if (trace_on && p.line == trace_l) begin
      $display("trace: cycle %0d: %s of line %h offset %0d accepted at %0d answered %s", cycle,
               p.op.name(), p.line, p.off, p.t_acc, rsp.resp.name());
    end
    last_rsp   = rsp;
    last_rsp_t = cycle;
    if (p.chk_ex && rsp.exokay !== p.ex_exp) begin
      fail($sformatf(
           "exclusive %s of line %h (src %0d): exokay %0d, expected %0d",
           p.op.name(),
           p.line,
           rsp.src,
           rsp.exokay,
           p.ex_exp
           ));
    end
    if (p.chk_drop && rsp.pf_drop !== p.drop_exp) begin
      fail($sformatf(
           "prefetch of line %h: pf_drop %0d, expected %0d (pf_mshr_reserve %0d)",
           p.line,
           rsp.pf_drop,
           p.drop_exp,
           csr.pf_mshr_reserve
           ));
    end
    // The check is meaningful only while the request it passes is still waiting.
    if (p.bound != 0 && pend.num() < 2) begin
      fail($sformatf(
           "%s of line %h: no request was waiting when it was answered", p.op.name(), p.line));
    end
    if (p.bound != 0 && cycle - p.t_acc > longint'(p.bound)) begin
      fail($sformatf(
           "%s of line %h behind a waiting request answered after %0d cycles, bound %0d",
           p.op.name(),
           p.line,
           cycle - p.t_acc,
           p.bound
           ));
    end
    if (rsp.op != p.op) begin
      fail($sformatf("response op %s to a %s request (line %h)", rsp.op.name(), p.op.name(), p.line
           ));
    end
    if (log_rsp) begin
      rsp_log.push_back('{op: p.op, line: p.line, off: p.off, resp: rsp.resp, t_acc: p.t_acc,
                        t_rsp: cycle});
    end
    if (p.op == AXL_OP_READ) begin
      bm_rf_t r;
      bit out;
      out = rf_mshr_of.exists(p.line) && rf_find(rf_mshr_of[p.line], r);
      if (out && p.rf_t >= 0 && r.t_ref == p.rf_t) begin
        // Accepted after the refill was handed over: a target after the primary (or a request
        // waiting for the install), answered only after the FILL.
        fail($sformatf(
             "read of line %h accepted at cycle %0d, after its refill (MSHR %0d, cycle %0d), %s",
             p.line,
             p.t_acc,
             r.mshr,
             r.t_ref,
             "answered before the last beat of that refill"
             ));
      end
      if (out && p.t_acc < r.t_ref) n_early++;
      if (out && strict_early) begin
        if (check_early(p)) begin
          if (!need_eq(rsp.rdata, p.exp, p.need)) report_data(p, rsp.rdata);
          n_rd_checked++;
        end else if (rsp.resp != AXL_RESP_OKAY) begin
          n_rd_err++;
        end
      end else if (rsp.resp == AXL_RESP_OKAY) begin
        if (!need_eq(rsp.rdata, p.exp, p.need)) report_data(p, rsp.rdata);
        n_rd_checked++;
      end else if (early_err_ok(p, out, r) || err_allowed(p.line, p.t_acc, rsp.resp)) begin
        n_rd_err++;
      end else begin
        fail($sformatf("read of line %h answered %s without a failed fill", p.line, rsp.resp.name()
             ));
      end
    end else if (p.op == AXL_OP_WRITE) begin
      if (rsp.resp != AXL_RESP_OKAY) begin
        fail($sformatf("write to line %h answered %s", p.line, rsp.resp.name()));
      end
    end else if (p.op == AXL_OP_ATOMIC) begin
      // Atomics are issued only while no refill error is injected.
      if (rsp.resp != AXL_RESP_OKAY) begin
        fail($sformatf("atomic on line %h answered %s", p.line, rsp.resp.name()));
      end else if (rsp.rdata !== p.exp) begin
        report_data(p, rsp.rdata);
      end
      n_amo_checked++;
    end else if (p.op == AXL_OP_SPM_READ || p.op == AXL_OP_SPM_WRITE) begin
      if (p.spm_decerr) begin
        if (rsp.resp != AXL_RESP_DECERR) begin
          fail($sformatf(
               "%s of a way that is not scratchpad answered %s", p.op.name(), rsp.resp.name()));
        end
        n_spm_decerr++;
      end else if (rsp.resp != AXL_RESP_OKAY) begin
        fail($sformatf("%s of a scratchpad way answered %s", p.op.name(), rsp.resp.name()));
      end else if (p.op == AXL_OP_SPM_READ && rsp.rdata !== p.exp) begin
        report_data(p, rsp.rdata);
      end
    end else if (p.op == AXL_OP_PREFETCH) begin
      if (rsp.resp != AXL_RESP_OKAY && !err_allowed(p.line, p.t_acc, rsp.resp)) begin
        fail($sformatf(
             "prefetch of line %h answered %s without a failed fill", p.line, rsp.resp.name()));
      end
    end else if (p.op == AXL_OP_CLEAN || p.op == AXL_OP_CLEAN_INVAL || p.op == AXL_OP_SYNC) begin
      // A clean that pushed its line is answered with its write-back's acknowledgement
      // (doc/bank.rst, S3 action MRSP; a SYNC with the first error among the write-backs it
      // waited for): an error only when a write-back of its line (its set, by set and way; any
      // line for a SYNC) handed over after its acceptance was acknowledged with that error.
      if (rsp.resp != AXL_RESP_OKAY && !mnt_err_allowed(p, rsp.resp)) begin
        fail($sformatf(
             "%s of line %h answered %s without a write-back acknowledged so",
             p.op.name(),
             p.line,
             rsp.resp.name()
             ));
      end
    end else begin
      if (rsp.resp != AXL_RESP_OKAY) begin
        fail($sformatf("%s of line %h answered %s", p.op.name(), p.line, rsp.resp.name()));
      end
    end
    if (p.timed) begin
      int unsigned lat;
      if (n_timed == 0) timed_first_rsp = cycle;
      timed_last_rsp = cycle;
      lat = unsigned'(32'(cycle - p.t_acc));
      if (n_timed == 0 || lat < lat_min) lat_min = lat;
      if (n_timed == 0 || lat > lat_max) lat_max = lat;
      n_timed++;
    end
    pend.delete(k);
    free_tags[rsp.src].push_back(32'(rsp.tag));
    last_progress = cycle;
  endfunction

  function automatic void on_side_outputs();
    if (err_valid) begin
      if (32'(err.bank) != BankIdx) fail($sformatf("err_o.bank %0d", err.bank));
      if (err.kind == AXL_ERR_MEM_WRITE && exp_err.exists(err.line) && exp_err[err.line] > 0) begin
        exp_err[err.line]--;
        n_err_rec++;
      end else begin
        fail($sformatf("unexpected error record %s line %h", err.kind.name(), err.line));
      end
    end
    if (wr_obs_valid) begin
      line_t l;
      l = wr_obs_line;
      // Every write is observed once; whether atomics and scratchpad writes are observed too
      // is not specified, so they may be.
      if (!wr_acc.exists(l) && !opt_acc.exists(l)) begin
        fail($sformatf("write observation of line %h, never written", l));
      end else begin
        if (!wr_obs_cnt.exists(l)) wr_obs_cnt[l] = 0;
        if (wr_obs_cnt[l] >= (wr_acc.exists(
                l
            ) ? wr_acc[l] : 0) + (opt_acc.exists(
                l
            ) ? opt_acc[l] : 0)) begin
          fail($sformatf("more write observations of line %h than writes", l));
        end
        wr_obs_cnt[l]++;
      end
      n_wr_obs++;
    end
    if (pf_evt_valid) begin
      if (pf_evt.kind == AXL_PFE_RSVD) fail("prefetch event of the reserved kind");
      if (!offs.exists(pf_evt.line)) begin
        fail($sformatf(
             "prefetch event %s of line %h, never requested", pf_evt.kind.name(), pf_evt.line));
      end
    end
  endfunction

  // idle_o: nothing in flight. One cycle of lag is allowed, since the specification does not
  // say whether idle_o is registered.
  function automatic void check_idle();
    if (!idle) return;
    if (rsp_valid || refill_valid || wb_valid) fail("idle_o with a valid output");
    if (32'(mshr_free) != NumMshr) fail($sformatf("idle_o with mshr_free_o %0d", mshr_free));
    foreach (pend[k]) begin
      if (cycle - pend[k].t_acc >= 2) begin
        fail($sformatf(
             "idle_o while the request of line %h accepted at cycle %0d is unanswered",
             pend[k].line,
             pend[k].t_acc
             ));
        break;
      end
    end
    foreach (refill_out[m]) begin
      if (cycle - refill_out[m].t >= 2) begin
        fail($sformatf("idle_o while the refill of MSHR %0d is outstanding", m));
        break;
      end
    end
    foreach (wb_out[w]) begin
      if (cycle - wb_out[w].t >= 2) begin
        fail($sformatf("idle_o while write-back %0d is not acknowledged", w));
        break;
      end
    end
  endfunction

  function automatic void check_stability();
    if (rsp_hold && (!rsp_valid || rsp !== rsp_prev)) fail("rsp_o changed before its handshake");
    if (refill_hold && (!refill_valid || refill !== refill_prev)) begin
      fail("refill_o changed before its handshake");
    end
    if (wb_hold && (!wb_valid || wb !== wb_prev)) fail("wb_o changed before its handshake");
    rsp_hold = rsp_valid && !rsp_ready;
    rsp_prev = rsp;
    refill_hold = refill_valid && !refill_ready;
    refill_prev = refill;
    wb_hold = wb_valid && !wb_ready;
    wb_prev = wb;
  endfunction

  function automatic void observe();
    if ($isunknown(
            {
              req_ready,
              rsp_valid,
              refill_valid,
              wb_valid,
              pf_evt_valid,
              wr_obs_valid,
              err_valid,
              idle
            }
        )) begin
      fail("a valid, ready or idle_o output is X");
    end
    if (rsp_valid && $isunknown({rsp.src, rsp.tag, rsp.op, rsp.resp})) fail("rsp_o has X bits");
    if (refill_valid && $isunknown(refill)) fail("refill_o has X bits");
    if (wb_valid && $isunknown({wb.line, wb.bank, wb.wb, wb.strb})) fail("wb_o has X bits");
    if (err_valid && $isunknown(err)) fail("err_o has X bits");
    if (wr_obs_valid && $isunknown(wr_obs_line)) fail("wr_obs_line_o has X bits");
    if (32'(mshr_free) > NumMshr) fail($sformatf("mshr_free_o %0d", mshr_free));
    if (req_ready && !swept) swept = 1'b1;
    if (!swept && idle) fail("idle_o during the reset sweep");
    check_stability();
    for (int unsigned i = 0; i < NumObs; i++) if (obs_vec[i] === 1'b1) obs_cnt[i]++;
    if (swept) check_idle();
    if (wb_ack_valid) on_wb_ack();
    if (wb_valid && wb_ready) on_wb();
    if (refill_valid && refill_ready) on_refill();
    if (req_valid && req_ready) on_req();
    if (rsp_valid && rsp_ready) on_rsp();
    // A refill whose last beat arrived in this cycle completes after the responses of the cycle,
    // which are therefore answered before its last beat was taken.
    while (bm_done.size() > 0) begin
      bm_rf_t r;
      r = bm_done.pop_front();
      on_fill(r);
    end
    if (cycle % 64 == 0) check_waiting();
    on_side_outputs();
    if (unsigned'(refill_out.num()) > NumMshr) fail("more refills outstanding than MSHRs");
    if (unsigned'(wb_out.num()) > NumWbOut) fail("more write-backs outstanding than records");
  endfunction

  // Watchdog per request: every request is answered within ReqLimit cycles of its acceptance, so
  // that a lost target is found even while other requests keep the bank busy.
  function automatic void check_waiting();
    foreach (pend[k]) begin
      if (!pend[k].late && cycle - pend[k].t_acc > ReqLimit) begin
        fail($sformatf(
             "%s of line %h (src %0d tag %0d) accepted at cycle %0d unanswered after %0d cycles",
             pend[k].op.name(),
             pend[k].line,
             k / NumTags,
             k % NumTags,
             pend[k].t_acc,
             ReqLimit
             ));
        pend[k].late = 1'b1;
      end
    end
  endfunction

  // The cycle process: drive on the falling edge, probe that no valid depends on a ready and
  // that req_ready_o depends on no input, then check the cycle's handshakes.
  initial begin
    logic [3:0] probe;
    cycle = 0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b0;
    refill_ready = 1'b0;
    fill_beat_valid = 1'b0;
    fill_beat = '0;
    wb_ready = 1'b0;
    wb_ack_valid = 1'b0;
    wb_ack = '0;
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) continue;
      drive_req();
      bm_drive();
      ack_drive();
      begin
        automatic logic rv = req_valid;
        automatic logic fv = fill_beat_valid;
        req_valid = 1'b0;
        fill_beat_valid = 1'b0;
        rsp_ready = 1'b0;
        refill_ready = 1'b0;
        wb_ready = 1'b0;
        #1;
        probe = {req_ready, rsp_valid, refill_valid, wb_valid};
        req_valid = rv;
        fill_beat_valid = fv;
        rsp_ready = ($urandom_range(99) < rsp_pct);
        refill_ready = ($urandom_range(99) < refill_pct);
        wb_ready = ($urandom_range(99) < wb_pct);
        #1;
        if (probe !== {req_ready, rsp_valid, refill_valid, wb_valid}) begin
          fail($sformatf(
               "req_ready/rsp/refill/wb valid %b with readies low, %b with them set",
               probe,
               {
                 req_ready, rsp_valid, refill_valid, wb_valid
               }
               ));
        end
      end
      observe();
    end
  end

  // -------------------------------------------------------------------------------------------
  // Phases, on the rising edge (the cycle process sleeps then)
  // -------------------------------------------------------------------------------------------
  // Waits until every request is answered; a request owed for StallLimit cycles is a deadlock.
  task automatic wait_answered(string what);
    while (pend.num() > 0 || holding || dir_q.size() > 0) begin
      @(posedge clk);
      if (cycle - last_progress > StallLimit) begin
        fail($sformatf(
             "deadlock in %s: %0d requests unanswered for %0d cycles", what, pend.num(), StallLimit
             ));
        dump_state();
        finish();
      end
    end
  endtask

  // Waits until the bank and the memory model hold nothing in flight.
  task automatic wait_quiet(string what);
    longint t0;
    t0 = cycle;
    while (!(idle === 1'b1 && pend.num() == 0 && !holding && refill_out.num() == 0 &&
             wb_out.num() == 0 && bm_order.size() == 0 && ack_q.size() == 0)) begin
      @(posedge clk);
      if (cycle - t0 > StallLimit) begin
        fail($sformatf("%s: the bank did not become idle in %0d cycles", what, StallLimit));
        dump_state();
        finish();
      end
    end
  endtask

  function automatic void dump_state();
    $display("state: %0d requests pending, holding %0d, %0d refills, %0d with beats to send",
             pend.num(), holding, refill_out.num(), bm_order.size());
    $display("state: %0d write-backs outstanding, %0d acks queued, idle_o %b, req_ready %b",
             wb_out.num(), ack_q.size(), idle, req_ready);
    $display("state: rsp_valid %b refill_valid %b wb_valid %b mshr_free %0d", rsp_valid,
             refill_valid, wb_valid, mshr_free);
    foreach (pend[k]) begin
      $display("  pending: src %0d tag %0d op %s line %h accepted at %0d", k / NumTags,
               k % NumTags, pend[k].op.name(), pend[k].line, pend[k].t_acc);
    end
  endfunction

  // Reset sweep: one set per cycle, requests refused until it is done (doc/bank.rst,
  // "Arrays"). A bank that never becomes ready within one cycle per data line is hung.
  task automatic wait_sweep();
    int unsigned sweep_cycles;
    sweep_cycles = 0;
    while (!swept) begin
      @(posedge clk);
      sweep_cycles++;
      if (sweep_cycles > Sets * Ways + 64) begin
        fail($sformatf("req_ready_o not high %0d cycles after reset", sweep_cycles));
        finish();
      end
    end
    $display("reset sweep: req_ready_o high %0d cycles after reset", sweep_cycles);
    if (sweep_cycles + SweepSlack < SweepCycles || sweep_cycles > SweepCycles + SweepSlack) begin
      fail($sformatf(
           "req_ready_o high %0d cycles after reset; the sweep takes %0d cycles",
           sweep_cycles,
           SweepCycles
           ));
    end
    last_progress = cycle;
  endtask

  // Asynchronous reset in the middle of traffic. The bank loses its content, dirty lines
  // included, and every request, refill and write-back in flight; the memory keeps every
  // write-back handed over before the reset. The reference restarts from the memory.
  task automatic reset_under_traffic();
    #3;
    rst_n = 1'b0;
    req_valid = 1'b0;
    wb_ack_valid = 1'b0;
    $display("cycle %0d: reset with %0d requests, %0d refills, %0d write-backs in flight", cycle,
             pend.num(), refill_out.num(), wb_out.num());
    foreach (pend[k]) free_tags[k/NumTags].push_back(k % NumTags);
    if (holding) free_tags[cur_req.src].push_back(32'(cur_req.tag));
    pend.delete();
    holding = 1'b0;
    dir_q.delete();
    refill_out.delete();
    refill_lines.delete();
    bm_clear();
    rf_mshr_of.delete();
    rf_hist.delete();
    wb_out.delete();
    wb_lines.delete();
    exp_err.delete();
    wr_acc.delete();
    wr_obs_cnt.delete();
    opt_acc.delete();
    spm_mem.delete();
    ref_mem.lines = dram.lines;
    rsp_hold = 1'b0;
    refill_hold = 1'b0;
    wb_hold = 1'b0;
    swept = 1'b0;
    // Held over one to three rising edges, released inside a cycle.
    repeat ($urandom_range(3, 1)) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
    n_resets++;
    wait_sweep();
  endtask

  // Random traffic for `n` requests, the profile changing every few hundred cycles.
  task automatic run_random(longint n, string what);
    int unsigned left;  // cycles of the current profile still to run
    int unsigned stall;  // channel stalled by it: 0 none, 1 rsp, 2 refill, 3 wb, 4 fill beats
    int unsigned kept;  // percentage of the stalled channel before the stall
    gen_target = gen_issued + n;
    gen_on = 1'b1;
    left = 0;
    stall = 0;
    kept = 0;
    while (gen_issued < gen_target) begin
      new_profile();
      left  = $urandom_range(800, 100);
      stall = 0;
      // Short stalls of a whole channel: only in short profiles.
      if (left < 200 && $urandom_range(2) == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            stall   = 1;
            kept    = rsp_pct;
            rsp_pct = 0;
          end
          1: begin
            stall = 2;
            kept = refill_pct;
            refill_pct = 0;
          end
          2: begin
            stall  = 3;
            kept   = wb_pct;
            wb_pct = 0;
          end
          default: begin
            stall   = 4;
            bm_hold = 1'b1;
          end
        endcase
      end
      while (left > 0 && gen_issued < gen_target) begin
        @(posedge clk);
        left--;
        if (pend.num() > 0 && cycle - last_progress > StallLimit) begin
          fail($sformatf("deadlock in %s: no response for %0d cycles", what, StallLimit));
          dump_state();
          finish();
        end
      end
    end
    gen_on = 1'b0;
    // A stall lasts for its profile only. The last profile ends when the requests run out, and
    // the phase that follows keeps its percentages: the rest of a stall still runs (the requests
    // in flight wait against it, fewer than 200 cycles), then the channel moves again, else a
    // drain with, say, refill_ready never set would wait for an answer that cannot come.
    if (stall != 0) begin
      repeat (left) @(posedge clk);
      case (stall)
        1: rsp_pct = kept;
        2: refill_pct = kept;
        3: wb_pct = kept;
        default: bm_hold = 1'b0;
      endcase
    end
  endtask

  function automatic int unsigned compare_memory(bit report);
    bit keys[line_t];
    int unsigned diffs;
    ref_mem.add_keys(keys);
    dram.add_keys(keys);
    diffs = 0;
    foreach (keys[l]) begin
      if (dram.read(l) !== ref_mem.read(l)) begin
        if (report && diffs < 8) begin
          data_t m;
          data_t r;
          m = dram.read(l);
          r = ref_mem.read(l);
          for (int unsigned by = 0; by < LineBytes; by++) begin
            if (m[8*by+:8] !== r[8*by+:8]) begin
              $display("  line %h byte %0d: memory %h, reference %h", l, by, m[8*by+:8],
                       r[8*by+:8]);
              break;
            end
          end
        end
        diffs++;
      end
    end
    return diffs;
  endfunction

  // Flush by evictions: rounds of reads of lines never written, one per touched set and round,
  // each round answered before the next, until the memory equals the reference.
  task automatic flush_and_compare(output int unsigned sets_n, output int unsigned rounds);
    bit set_seen[int unsigned];
    int unsigned set_list[$];
    bit keys[line_t];
    int unsigned diffs;
    ref_mem.add_keys(keys);
    dram.add_keys(keys);
    foreach (keys[l]) set_seen[gen.set_of(l)] = 1'b1;
    foreach (set_seen[s]) set_list.push_back(s);
    sets_n = unsigned'(set_list.size());
    quiet_profile();
    rounds = 0;
    diffs  = 1;
    while (diffs != 0 && rounds < 4 * Ways) begin
      for (int unsigned i = 0; i < Ways; i++) begin
        foreach (set_list[j]) begin
          axl_req_t r;
          r = '0;
          r.op = AXL_OP_READ;
          r.addr = {gen.flush_line(set_list[j], rounds), 6'd0};
          r.alloc = 1'b1;
          dir_q.push_back(r);
        end
        wait_answered("flush");
        rounds++;
      end
      wait_quiet("flush");
      diffs = compare_memory(1'b0);
      $display("flush: %0d lines differ after %0d rounds", diffs, rounds);
    end
    if (diffs != 0) begin
      bit dkeys[line_t];
      int unsigned n;
      void'(compare_memory(1'b1));
      fail($sformatf(
           "after %0d flush rounds %0d lines of memory differ from the reference", rounds, diffs));
      // Diagnosis: read a few of them back; a data error below means the bank lost the write,
      // none means the line is still held (dirty) by the bank.
      ref_mem.add_keys(dkeys);
      n = 0;
      foreach (dkeys[l]) begin
        if (n < 4 && dram.read(l) !== ref_mem.read(l)) begin
          axl_req_t r;
          r = '0;
          r.op = AXL_OP_READ;
          r.addr = {l, 6'd0};
          r.alloc = 1'b1;
          dir_q.push_back(r);
          $display("  reading back line %h (set %0d)", l, gen.set_of(l));
          n++;
        end
      end
      wait_answered("flush diagnosis");
    end
  endtask

  // One directed request on a quiet bank; returns when it is answered and the bank is idle.
  task automatic one_req(axl_req_t r, string what);
    if (r.op == AXL_OP_CLEAN || r.op == AXL_OP_INVAL || r.op == AXL_OP_CLEAN_INVAL) begin
      r.src = AXL_SRC_MAINT;
    end
    finish_req(r);
    dir_q.push_back(r);
    wait_answered(what);
    wait_quiet(what);
  endtask

  function automatic axl_req_t mk(axl_op_e op, line_t l, logic [PartW-1:0] part);
    axl_req_t r;
    r = '0;
    r.op = op;
    r.addr = {l, 6'd0};
    r.alloc = 1'b1;
    r.part = part;
    if (op == AXL_OP_WRITE) begin
      for (int unsigned w = 0; w < LineBits / 32; w++) r.wdata[32*w+:32] = $urandom();
      r.wstrb = gen.partial_strb();
    end
    return r;
  endfunction

  function automatic axl_req_t mk_setway(axl_op_e op, line_t l, logic [WayW-1:0] way, bit pmatch,
                                         logic [PartW-1:0] part);
    axl_req_t r;
    r = mk(op, l, part);
    r.setway = 1'b1;
    r.way = way;
    r.part_match = pmatch;
    return r;
  endfunction

  function automatic void clear_logs();
    wb_log.delete();
    wb_strb_log.delete();
    wb_data_log.delete();
    refill_log.delete();
    wb_partial_log = 0;
  endfunction

  // The write-backs since clear_logs() are exactly `n` whole-line write-backs of `l`.
  function automatic void expect_wb(line_t l, int unsigned n, string what);
    int unsigned k;
    k = 0;
    foreach (wb_log[i]) if (wb_log[i] == l) k++;
    if (k != n || unsigned'(wb_log.size()) != n || wb_partial_log != 0) begin
      fail($sformatf(
           "%s: %0d write-backs (%0d of line %h, %0d partial), expected %0d",
           what,
           wb_log.size(),
           k,
           l,
           wb_partial_log,
           n
           ));
    end
  endfunction

  function automatic void expect_refill(line_t l, int unsigned n, string what);
    if (unsigned'(refill_log.size()) != n || (n > 0 && refill_log[0] != l)) begin
      fail($sformatf("%s: %0d refills, expected %0d of line %h", what, refill_log.size(), n, l));
    end
  endfunction

  // Maintenance operations on a quiet bank (doc/bank.rst, S3 action MAINT): a clean writes a
  // dirty line back once and keeps it, an invalidate drops it without a write-back, a clean and
  // invalidate does both, by address, by set and way, and by partition.
  task automatic maint_checks();
    line_t l;
    int unsigned set;
    quiet_profile();
    l   = gen.conflict[1][0];
    set = gen.set_of(l);
    // Start from a set without dirty lines.
    for (int unsigned w = 0; w < Ways; w++) begin
      one_req(mk_setway(AXL_OP_CLEAN_INVAL, l, WayW'(w), 1'b0, '0), "maintenance set-up");
    end
    one_req(mk(AXL_OP_WRITE, l, '0), "maintenance: write");
    clear_logs();
    one_req(mk(AXL_OP_CLEAN, l, '0), "maintenance: clean");
    expect_wb(l, 1, "clean of a dirty line");
    if (dram.read(l) !== ref_mem.read(l)) fail("clean: memory differs from the reference");
    clear_logs();
    one_req(mk(AXL_OP_CLEAN, l, '0), "maintenance: second clean");
    expect_wb(l, 0, "clean of a clean line");
    clear_logs();
    one_req(mk(AXL_OP_WRITE, l, '0), "maintenance: write after clean");
    expect_refill(l, 0, "write to a cleaned line (still valid)");
    clear_logs();
    one_req(mk(AXL_OP_CLEAN_INVAL, l, '0), "maintenance: clean and invalidate");
    expect_wb(l, 1, "clean and invalidate of a dirty line");
    clear_logs();
    one_req(mk(AXL_OP_READ, l, '0), "maintenance: read after clean and invalidate");
    expect_refill(l, 1, "read of an invalidated line");
    one_req(mk(AXL_OP_WRITE, l, '0), "maintenance: write before invalidate");
    clear_logs();
    one_req(mk(AXL_OP_INVAL, l, '0), "maintenance: invalidate");
    expect_wb(l, 0, "invalidate of a dirty line");
    // The written bytes are dropped: memory holds the line again.
    ref_mem.lines[l] = dram.read(l);
    clear_logs();
    one_req(mk(AXL_OP_READ, l, '0), "maintenance: read after invalidate");
    expect_refill(l, 1, "read of an invalidated line");
    // By set and way: of all ways of the set, only the one holding the line writes back.
    one_req(mk(AXL_OP_WRITE, l, '0), "maintenance: write before set/way clean");
    clear_logs();
    for (int unsigned w = 0; w < Ways; w++) begin
      one_req(mk_setway(AXL_OP_CLEAN, l, WayW'(w), 1'b0, '0), "maintenance: clean by set and way");
    end
    expect_wb(l, 1, "clean by set and way of every way of the set");
    // By partition: the line allocated by partition 1 is cleaned only when partition 1 is named.
    one_req(mk(AXL_OP_CLEAN_INVAL, l, '0), "maintenance: drop before partition test");
    one_req(mk(AXL_OP_WRITE, l, 3'd1), "maintenance: write by partition 1");
    clear_logs();
    for (int unsigned w = 0; w < Ways; w++) begin
      one_req(mk_setway(AXL_OP_CLEAN_INVAL, l, WayW'(w), 1'b1, 3'd0), "maintenance: partition 0");
    end
    expect_wb(l, 0, "clean and invalidate by set and way of partition 0");
    clear_logs();
    for (int unsigned w = 0; w < Ways; w++) begin
      one_req(mk_setway(AXL_OP_CLEAN_INVAL, l, WayW'(w), 1'b1, 3'd1), "maintenance: partition 1");
    end
    expect_wb(l, 1, "clean and invalidate by set and way of partition 1");
    if (dram.read(l) !== ref_mem.read(l)) fail("partition clean: memory differs");
    $display("maintenance checks done on line %h (set %0d)", l, set);
  endtask

  // A fresh line of set `set` (absent from the cache, never written): flush rounds past any
  // that flush_and_compare or the other directed checks use.
  function automatic line_t fresh_line(int unsigned set, int unsigned k);
    return gen.flush_line(set % Sets, 8 * Ways + 16 + k);
  endfunction

  // Maintenance answers that carry a write-back's acknowledgement (doc/bank.rst, S3 actions
  // MAINT, SYNC and MNT_RSP), on a quiet bank with slow acknowledgements:
  // - a clean (and a clean and invalidate) of a dirty line is answered after the
  //   acknowledgement of the write-back it pushed, with that acknowledgement's response;
  // - a clean of an absent line whose newest data is in the write-back buffer (a write around
  //   the cache) is answered after that write-back's acknowledgement;
  // - a SYNC is answered after every write-back accepted before it, with OKAY or the first
  //   error among their acknowledgements.
  task automatic mrsp_checks();
    line_t l;
    line_t a;
    line_t b;
    axl_req_t r;
    quiet_profile();
    ack_lat_lo = 60;
    ack_lat_hi = 80;
    l = fresh_line(gen.set_of(gen.conflict[1][0]) + 3, 0);
    for (int k = 0; k < 2; k++) begin
      axl_op_e op;
      op = (k == 0) ? AXL_OP_CLEAN : AXL_OP_CLEAN_INVAL;
      one_req(mk(AXL_OP_WRITE, l, '0), "clean response: write");
      wb_err_pct = 100;
      one_req(mk(op, l, '0), "clean response: clean of a dirty line, write-back error");
      wb_err_pct = 0;
      if (last_rsp.op != op || !last_ack_t.exists(l)) begin
        fail($sformatf("%s of a dirty line: no write-back acknowledged", op.name()));
      end else begin
        if (last_rsp.resp != last_ack_resp[l] || last_rsp.resp == AXL_RESP_OKAY) begin
          fail($sformatf(
               "%s of a dirty line: answered %s, its write-back was acknowledged %s",
               op.name(),
               last_rsp.resp.name(),
               last_ack_resp[l].name()
               ));
        end
        if (last_rsp_t <= last_ack_t[l]) begin
          fail($sformatf(
               "%s of a dirty line answered at cycle %0d, write-back acknowledged at %0d",
               op.name(),
               last_rsp_t,
               last_ack_t[l]
               ));
        end
      end
      wait_quiet("clean response");
    end
    // A write around the cache, then a clean of its (absent) line while the write-back waits.
    a = fresh_line(gen.set_of(gen.conflict[1][0]) + 4, 0);
    r = mk(AXL_OP_WRITE, a, '0);
    r.alloc = 1'b0;
    finish_req(r);
    dir_q.push_back(r);
    r = mk(AXL_OP_CLEAN, a, '0);
    r.src = AXL_SRC_MAINT;
    finish_req(r);
    dir_q.push_back(r);
    wait_answered("clean behind a write around");
    if (last_rsp.op != AXL_OP_CLEAN || !last_ack_t.exists(a) || last_rsp_t <= last_ack_t[a]) begin
      fail($sformatf(
           "clean of a line in the write-back buffer answered at cycle %0d before its %s",
           last_rsp_t,
           last_ack_t.exists(
               a
           ) ? "acknowledgement" : "write-back"
           ));
    end
    wait_quiet("clean behind a write around");
    // SYNC after two writes around (OKAY), then after one acknowledged with an error.
    for (int k = 0; k < 2; k++) begin
      a = fresh_line(gen.set_of(gen.conflict[1][0]) + 5, 1 + 2 * k);
      b = fresh_line(gen.set_of(gen.conflict[1][0]) + 6, 2 + 2 * k);
      wb_err_pct = 100 * k;
      r = mk(AXL_OP_WRITE, a, '0);
      r.alloc = 1'b0;
      finish_req(r);
      dir_q.push_back(r);
      r = mk(AXL_OP_WRITE, b, '0);
      r.alloc = 1'b0;
      finish_req(r);
      dir_q.push_back(r);
      r = mk(AXL_OP_SYNC, a, '0);
      r.src = AXL_SRC_MAINT;
      dir_q.push_back(r);
      wait_answered("sync");
      wb_err_pct = 0;
      if (last_rsp.op != AXL_OP_SYNC || !last_ack_t.exists(a) || !last_ack_t.exists(b)) begin
        fail("sync: answered before its write-backs were handed over");
      end else begin
        if (last_rsp_t <= last_ack_t[a] || last_rsp_t <= last_ack_t[b]) begin
          fail($sformatf(
               "sync answered at cycle %0d, write-backs acknowledged at %0d and %0d",
               last_rsp_t,
               last_ack_t[a],
               last_ack_t[b]
               ));
        end
        if (k == 0 && last_rsp.resp != AXL_RESP_OKAY) begin
          fail($sformatf(
               "sync after write-backs acknowledged OKAY answered %s", last_rsp.resp.name()));
        end
        if (k == 1 && last_rsp.resp != last_ack_resp[a] && last_rsp.resp != last_ack_resp[b]) begin
          fail($sformatf(
               "sync after write-backs acknowledged %s and %s answered %s",
               last_ack_resp[a].name(),
               last_ack_resp[b].name(),
               last_rsp.resp.name()
               ));
        end
      end
      wait_quiet("sync");
    end
    quiet_profile();
    $display("clean and sync response checks done");
  endtask

  // Prefetch drop rule (doc/bank.rst, S3 action of a PREFETCH miss; doc/pf.rst, "Credit
  // rule"): it allocates only if more than csr_i.pf_mshr_reserve MSHRs are free (the count at
  // the decision, net of an allocation in S4), else it is answered with rsp.pf_drop = 1 and no
  // refill, so that the reserve stays for demand misses; a prefetch of a resident line is
  // answered pf_drop = 0.
  task automatic pf_drop_checks();
    line_t l;
    line_t l1;
    axl_req_t r;
    int unsigned res[3];
    bit drop[3];
    quiet_profile();
    res[0] = NumMshr;  // nothing may be allocated
    drop[0] = 1'b1;
    res[1] = NumMshr - 1;  // NumMshr free: above the reserve
    drop[1] = 1'b0;
    res[2] = NumMshr - 1;  // one demand miss in flight: NumMshr - 1 free, at the reserve
    drop[2] = 1'b1;
    dir_drop_chk = 1'b1;
    for (int k = 0; k < 3; k++) begin
      l = fresh_line(gen.set_of(gen.conflict[2][0]) + 1, k);
      if (k == 1) l1 = l;
      csr.pf_mshr_reserve = 5'(res[k]);
      @(negedge clk);
      clear_logs();
      if (k == 2) begin
        // A demand miss holds one MSHR (slow fill) while the prefetch arrives.
        bm_first_lo  = 300;
        bm_first_hi  = 300;
        dir_drop_chk = 1'b0;
        dir_q.push_back(mk(AXL_OP_READ, fresh_line(gen.set_of(gen.conflict[2][0]) + 7, k), '0));
        while (dir_q.size() > 0 || holding) @(posedge clk);
        repeat (10) @(posedge clk);
        clear_logs();
        dir_drop_chk = 1'b1;
      end
      dir_drop_exp = drop[k];
      r = mk(AXL_OP_PREFETCH, l, '0);
      r.src = AXL_SRC_PF;
      one_req(r, "prefetch drop rule");
      expect_refill(l, drop[k] ? 0 : 1, $sformatf("prefetch with %0d MSHRs reserved", res[k]));
      wait_quiet("prefetch drop rule");
      quiet_profile();
    end
    // The line of the second one is resident: a prefetch of it is answered at once, not
    // dropped.
    clear_logs();
    dir_drop_exp = 1'b0;
    r = mk(AXL_OP_PREFETCH, l1, '0);
    r.src = AXL_SRC_PF;
    one_req(r, "prefetch of a resident line");
    expect_refill(l1, 0, "prefetch of a resident line");
    dir_drop_chk = 1'b0;
    csr.pf_mshr_reserve = '0;
    $display("prefetch drop checks done");
  endtask

  function automatic axl_req_t mk_ex(axl_op_e op, line_t l, int unsigned port, int unsigned slot);
    axl_req_t r;
    r = mk(op, l, '0);
    r.src = axl_src_e'(port);
    r.excl = 1'b1;
    r.excl_slot = ExclSlotW'(slot);
    return r;
  endfunction

  // Exclusive accesses at the bank (architecture, "Exclusive accesses"; doc/bank.rst,
  // "Exclusive reservations"): an exclusive read sets the reservation of (src, slot) and is
  // answered exokay; an exclusive write passes (exokay, written) only when that entry holds its
  // line, and consumes it; any write of the line, from any source, clears it; of competing
  // exclusive writes at most one passes; a failing exclusive write writes nothing (the read
  // back and the reference check the data).
  task automatic excl_checks();
    line_t l;
    line_t m;
    int unsigned q;
    quiet_profile();
    q = (Cfg.NumPorts > 1) ? 1 : 0;
    l = fresh_line(gen.set_of(gen.conflict[2][0]) + 2, 0);
    m = fresh_line(gen.set_of(gen.conflict[2][0]) + 2, 1);
    // Miss path: the read allocates, the write hits.
    one_req(mk_ex(AXL_OP_READ, l, 0, 1), "exclusive read (miss)");
    one_req(mk_ex(AXL_OP_WRITE, l, 0, 1), "exclusive write (passes)");
    one_req(mk_ex(AXL_OP_WRITE, l, 0, 1), "second exclusive write (fails)");
    one_req(mk(AXL_OP_READ, l, '0), "read back");
    // A write from another source between: fails.
    one_req(mk_ex(AXL_OP_READ, l, 0, 2), "exclusive read");
    begin
      axl_req_t w;
      w = mk(AXL_OP_WRITE, l, '0);
      w.src = axl_src_e'(q);
      dir_keep_src = 1'b1;
      one_req(w, "intervening write from another source");
      dir_keep_src = 1'b0;
    end
    one_req(mk_ex(AXL_OP_WRITE, l, 0, 2), "exclusive write after a write (fails)");
    one_req(mk(AXL_OP_READ, l, '0), "read back");
    // Competing exclusive writes of two sources, back to back: the first passes, the second
    // finds its reservation cleared.
    one_req(mk_ex(AXL_OP_READ, l, 0, 3), "exclusive read, port 0");
    one_req(mk_ex(AXL_OP_READ, l, q, 4), "exclusive read, second source");
    dir_q.push_back(mk_ex(AXL_OP_WRITE, l, 0, 3));
    dir_q.push_back(mk_ex(AXL_OP_WRITE, l, q, 4));
    wait_answered("competing exclusive writes");
    one_req(mk(AXL_OP_READ, l, '0), "read back");
    // A reservation of another line does not let a write pass.
    one_req(mk_ex(AXL_OP_READ, l, 0, 5), "exclusive read of line l");
    one_req(mk_ex(AXL_OP_WRITE, m, 0, 5), "exclusive write of line m (fails)");
    // Invalidation is not a write: the reservation stays, and the exclusive write passes as an
    // allocation on the miss.
    one_req(mk(AXL_OP_INVAL, l, '0), "invalidate under a reservation");
    // The dirty bytes are dropped: memory holds the line again.
    ref_mem.lines[l] = dram.read(l);
    one_req(mk_ex(AXL_OP_WRITE, l, 0, 5), "exclusive write of an absent line (passes)");
    one_req(mk(AXL_OP_READ, l, '0), "read back");
    one_req(mk(AXL_OP_READ, m, '0), "read back");
    wait_quiet("exclusive checks");
    $display("exclusive checks done");
  endtask

  // Requests to other lines keep passing S3 while one waits in the wait table (doc/bank.rst,
  // "Wait table"): behind each waiting case of the S3 table, a read hit of another resident
  // line (another set) must be answered within WaitBound cycles of its acceptance. Fills and
  // acknowledgements are slow, so the waiting request is still parked then.
  task automatic wait_checks();
    line_t x;
    int unsigned sy;
    axl_req_t r;
    quiet_profile();
    x  = fresh_line(gen.set_of(gen.conflict[3][0]), 0);
    sy = gen.set_of(x) + 1;
    one_req(mk(AXL_OP_READ, x, '0), "wait checks: resident line");
    for (int c = 0; c < 5; c++) begin
      string what;
      line_t y;
      quiet_profile();
      bm_first_lo = 400;
      bm_first_hi = 400;
      // Rounds of these checks only: the sets of the directed checks derive from the hot sets
      // with fixed offsets and may coincide, and a line that another check left resident would
      // hit instead of waiting (the prefetch, exclusive and clean checks use rounds 0 to 4).
      y = fresh_line(sy, 60 + c);
      case (c)
        0: begin
          what = "write to a line with a read miss in flight";
          dir_q.push_back(mk(AXL_OP_READ, y, '0));
          dir_q.push_back(mk(AXL_OP_WRITE, y, '0));
        end
        1: begin
          what = "atomic miss";
          r = mk(AXL_OP_ATOMIC, y, '0);
          r.addr[OffW-1:0] = 6'd8;
          r.amo_op = AXL_AMO_ADD;
          r.amo_size = 2'd3;
          r.amo_ret = 1'b1;
          r.wstrb = '0;
          r.wstrb[15:8] = '1;
          r.wdata[127:64] = 64'd3;
          dir_q.push_back(r);
        end
        2: begin
          what = "fifth read target of one MSHR";
          for (int i = 0; i < 6; i++) dir_q.push_back(mk(AXL_OP_READ, y, '0));
        end
        3: begin
          what = "MSHR file full";
          for (int i = 0; i <= int'(NumMshr); i++) begin
            dir_q.push_back(mk(AXL_OP_READ, fresh_line(sy + 1 + i, 10 + c), '0));
          end
        end
        default: begin
          what = "write-back buffer full, slow acknowledgements";
          bm_first_lo = 1;
          bm_first_hi = 8;
          ack_lat_lo = 400;
          ack_lat_hi = 400;
          for (int i = 0; i <= int'(NumWbOut); i++) begin
            r = mk(AXL_OP_WRITE, fresh_line(sy + 1 + i, 40 + c), '0);
            r.alloc = 1'b0;
            dir_q.push_back(r);
          end
        end
      endcase
      while (dir_q.size() > 0 || holding) @(posedge clk);
      repeat (12) @(posedge clk);
      dir_bound = WaitBound;
      dir_q.push_back(mk(AXL_OP_READ, x, '0));
      while (dir_q.size() > 0 || holding) @(posedge clk);
      dir_bound = 0;
      wait_answered(what);
      wait_quiet(what);
      $display("wait check done: %s", what);
    end
    quiet_profile();
  endtask

  // Back-to-back atomics to one resident line: doc/bank.rst ("Atomics") states one atomic per
  // two cycles; then an atomic that misses.
  task automatic amo_checks();
    line_t l;
    quiet_profile();
    l = gen.conflict[2][0];
    one_req(mk(AXL_OP_READ, l, '0), "atomic set-up");
    n_timed = 0;
    n_timed_acc = 0;
    dir_timed = 1'b1;
    for (int unsigned i = 0; i < AmoBurst; i++) begin
      axl_req_t r;
      r = mk(AXL_OP_ATOMIC, l, '0);
      r.addr[OffW-1:0] = 6'd8;
      r.amo_op = AXL_AMO_ADD;
      r.amo_size = 2'd3;
      r.amo_ret = 1'b1;
      r.wstrb = '0;
      r.wstrb[15:8] = '1;
      r.wdata[127:64] = 64'(i + 1);
      dir_q.push_back(r);
    end
    wait_answered("atomic burst");
    dir_timed = 1'b0;
    $display("atomic burst: %0d atomics to one line answered in %0d cycles (first to last)",
             n_timed, timed_last_rsp - timed_first_rsp);
    if (n_timed != AmoBurst || timed_last_rsp - timed_first_rsp > AmoPeriodMax) begin
      fail($sformatf(
           "%0d atomics to one line answered over %0d cycles; one per two is specified",
           AmoBurst,
           timed_last_rsp - timed_first_rsp
           ));
    end
    wait_quiet("atomic burst");
    clear_logs();
    begin
      axl_req_t r;
      r = mk(AXL_OP_ATOMIC, gen.flush_line(gen.set_of(l), 4 * Ways + 1), '0);
      r.amo_op = AXL_AMO_SWAP;
      r.amo_size = 2'd2;
      r.addr[OffW-1:0] = 6'd4;
      r.wstrb = '0;
      r.wstrb[7:4] = '1;
      one_req(r, "atomic miss");
    end
    expect_refill(gen.flush_line(gen.set_of(l), 4 * Ways + 1), 1, "atomic miss");
  endtask

  // Read-hit latency and throughput on an idle bank, lines of the last flush round.
  task automatic hit_checks(int unsigned rounds);
    bit keys[line_t];
    bit set_seen[int unsigned];
    line_t lines[$];
    ref_mem.add_keys(keys);
    foreach (keys[l]) begin
      if (!set_seen.exists(gen.set_of(l)) && unsigned'(lines.size()) < BurstReads) begin
        set_seen[gen.set_of(l)] = 1'b1;
        lines.push_back(gen.flush_line(gen.set_of(l), rounds - 1));
      end
    end
    while (unsigned'(lines.size()) < BurstReads) lines.push_back(lines[0]);
    quiet_profile();
    foreach (lines[i]) begin
      axl_req_t r;
      r = '0;
      r.op = AXL_OP_READ;
      r.addr = {lines[i], 6'd0};
      r.alloc = 1'b1;
      dir_q.push_back(r);
    end
    wait_answered("hit warm-up");
    wait_quiet("hit warm-up");
    // One read alone, then a burst.
    n_timed = 0;
    n_timed_acc = 0;
    dir_timed = 1'b1;
    begin
      axl_req_t r;
      r = '0;
      r.op = AXL_OP_READ;
      r.addr = {lines[0], 6'd8};
      r.alloc = 1'b1;
      dir_q.push_back(r);
    end
    wait_answered("hit latency");
    if (n_timed != 1 || lat_max != HitLatency) begin
      fail($sformatf(
           "unloaded read-hit latency %0d cycles, the specification says %0d", lat_max, HitLatency
           ));
    end
    $display("read hit latency (req_i handshake to rsp_valid_o): %0d cycles", lat_max);
    wait_quiet("hit latency");
    n_timed = 0;
    n_timed_acc = 0;
    foreach (lines[i]) begin
      axl_req_t r;
      r = '0;
      r.op = AXL_OP_READ;
      r.addr = {lines[i], 6'd0};
      r.alloc = 1'b1;
      dir_q.push_back(r);
    end
    wait_answered("hit burst");
    dir_timed = 1'b0;
    $display("hit burst: %0d reads accepted in %0d cycles, answered %0d to %0d cycles later",
             n_timed, timed_last_acc - timed_first_acc + 1, lat_min, lat_max);
    if (timed_last_acc - timed_first_acc + 1 != longint'(BurstReads)) begin
      fail($sformatf(
           "%0d read hits took %0d cycles to be accepted; one per cycle is specified",
           BurstReads,
           timed_last_acc - timed_first_acc + 1
           ));
    end
    if (lat_max != HitLatency) begin
      fail($sformatf("read hit in a burst answered after %0d cycles", lat_max));
    end
  endtask

  `include "dv/unit/bank/tb_axl_bank_t_restart.svh"

  `include "dv/unit/bank/tb_axl_bank_t_fill_merge.svh"

  `include "dv/unit/bank/tb_axl_bank_t_fill_err.svh"

  task automatic finish();
    $display("bank %s: %0d requests: %0d writes, %0d prefetches", CfgName, n_req, n_wr, n_pf);
    $display("  %0d read responses checked, %0d answered with a fill error", n_rd_checked,
             n_rd_err);
    $display(
        "  %0d atomics (%0d answers checked), %0d scratchpad accesses (%0d DECERR), %0d cleans",
        n_amo, n_amo_checked, n_spm, n_spm_decerr, n_maint);
    $display("  %0d refills, %0d fills, %0d of them with an error", n_refill, n_fill, n_fill_err);
    $display("  %0d fill beats, %0d of them interleaved into another refill, %0d reads %s",
             bm_n_beats, bm_n_switch, n_early, "answered before the last beat of their refill");
    $display("  %0d write-backs, %0d acknowledged with an error, %0d error records", n_wb,
             n_wb_err, n_err_rec);
    $display("  %0d write observations, %0d resets under traffic", n_wr_obs, n_resets);
    $display("  observation points:");
    for (int unsigned i = 0; i < NumObs; i++) $display("  obs_%s: %0d", ObsName[i], obs_cnt[i]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    int unsigned seed;
    longint n_main;
    bit no_errors;
    bit no_reset;
    int unsigned sets_n;
    int unsigned rounds;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reqs=%d", n_main)) n_main = 20000;
    no_errors = $test$plusargs("no_errors");
    no_reset  = $test$plusargs("no_reset");
    trace_on  = $value$plusargs("trace_line=%h", trace_l);
    void'($urandom(int'(seed)));
    errors = 0;
    gen = new(Ways, Sets, SetW, SelW, Cfg.NumParts);
    ref_mem = new();
    dram = new();
    for (int unsigned s = 0; s < NumSrcKeys; s++) begin
      for (int unsigned t = 0; t < NumTags; t++) free_tags[s].push_back(t);
    end
    for (int unsigned i = 0; i < NumObs; i++) obs_cnt[i] = 0;
    // Configuration: partition 0 may use every way; the others a random non-empty subset,
    // sometimes a single way; on some seeds the top quarter of the ways is scratchpad.
    csr = '0;
    inj = '0;  // no error injection in this testbench
    csr.hash_mask[0] = 32'h5555_5555;
    csr.hash_mask[1] = 32'haaaa_aaaa;
    csr.pf_enable = 1'b1;
    for (int unsigned p = 0; p < MaxParts; p++) begin
      logic [MaxWays-1:0] m;
      m = '0;
      for (int unsigned w = 0; w < Ways; w++) m[w] = (p == 0) || ($urandom_range(1) == 1);
      if (p != 0 && $urandom_range(3) == 0) begin
        m = '0;
        m[$urandom_range(Ways-1)] = 1'b1;
      end
      if (m == '0) m[0] = 1'b1;
      csr.part_ways[p] = m;
    end
    if ($urandom_range(2) != 0) begin
      for (int unsigned w = Ways - Ways / 4; w < Ways; w++) csr.spm_ways[w] = 1'b1;
    end
    gen.spm_ways = csr.spm_ways;
    $display("bank %s, bank index %0d, seed %0d, %0d random requests, spm_ways %h", CfgName,
             BankIdx, seed, n_main, csr.spm_ways);
    bm_init();
    quiet_profile();
    holding = 1'b0;
    n_early = 0;
    strict_early = 1'b0;
    log_rsp = 1'b0;
    gen_on = 1'b0;
    gen_issued = 0;
    dir_timed = 1'b0;
    swept = 1'b0;
    cur_req = '0;
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    wait_sweep();
    last_progress = cycle;
    if (no_reset) begin
      run_random(n_main, "random traffic");
    end else begin
      run_random(n_main / 2, "random traffic");
      reset_under_traffic();
      run_random(n_main - n_main / 2, "random traffic after a reset");
    end
    if (!no_errors) begin
      // An atomic whose refill fails is answered with the error and changes nothing; the
      // reference applies atomics at acceptance, so they stay out of this phase.
      wait_answered("drain before errors");
      gen.set_mix_ext(0, 4, 3);
      fill_err_pct = 4;
      wb_err_pct   = 4;
      run_random(n_main / 4, "traffic with memory errors");
      fill_err_pct = 0;
      wb_err_pct   = 0;
      gen.set_mix_ext(6, 4, 3);
    end
    quiet_profile();
    wait_answered("drain");
    wait_quiet("drain");
    flush_and_compare(sets_n, rounds);
    $display("flush: %0d sets, %0d rounds", sets_n, rounds);
    hit_checks(rounds);
    maint_checks();
    mrsp_checks();
    pf_drop_checks();
    excl_checks();
    wait_checks();
    amo_checks();
    t_restart();
    t_fill_merge();
    t_fill_err();
    wait_quiet("end");
    // Every accepted write observed once; every write-back error reported.
    foreach (wr_acc[l]) begin
      if (!wr_obs_cnt.exists(
              l
          ) || wr_obs_cnt[l] < wr_acc[l] || wr_obs_cnt[l] > wr_acc[l] + (opt_acc.exists(
              l
          ) ? opt_acc[l] : 0)) begin
        fail($sformatf(
             "line %h: %0d writes, %0d write observations",
             l,
             wr_acc[l],
             wr_obs_cnt.exists(
                 l
             ) ? wr_obs_cnt[l] : 0
             ));
        break;
      end
    end
    foreach (exp_err[l]) begin
      if (exp_err[l] != 0) begin
        fail($sformatf("write-back error of line %h not reported", l));
        break;
      end
    end
    // The stimulus must have reached the bank's hard cases.
    for (int unsigned i = 0; i < NumObs; i++) begin
      if (obs_cnt[i] == 0 && (ObsName[i] != "fill_err" || !no_errors) &&
          (ObsName[i] != "spm" || csr.spm_ways != '0)) begin
        fail($sformatf("stimulus never reached obs_%s", ObsName[i]));
      end
    end
    if (n_rd_checked < n_main / 10) fail($sformatf("only %0d reads checked", n_rd_checked));
    if (bm_n_switch == 0) fail("stimulus never interleaved the beats of two refills");
    finish();
  end

  // Watchdog on simulated time: a hang anywhere, including the testbench.
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    // The limit is a plusarg, so the delay is not a constant.
    /* verilator lint_off ZERODLY */
    #(limit * 2 * HalfPeriod);
    /* verilator lint_on ZERODLY */
    $fatal(1, "watchdog: test did not finish in %0d cycles", limit);
  end

endmodule
