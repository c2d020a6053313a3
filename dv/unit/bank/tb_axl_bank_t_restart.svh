// Test restart of the bank testbench, a task of tb_axl_bank_body (included in its module scope;
// it uses the body's state, requests and checks).
// Early restart (doc/mem_mgr.rst, "Early restart"; doc/bank.rst, MSHR file): on a quiet bank a
// read miss is answered from the beats of its refill once every beat holding one of its
// need_words has arrived, CritLatMin to CritLatMax cycles after the last of those beats, and so
// before the line's last beat when that beat holds none of them and comes more than CritLatMax
// cycles after them; the beats come GapSlow cycles apart, so that the difference shows. Cases: the
// critical beat's words; one word; the critical beat and the next; the whole line; a needed word in
// the beat before the critical one (it arrives last); back-to-back beats; a primary with two
// secondary read targets and a third read accepted after the primary's answer, which must all be
// answered after the last beat (the FILL answers them) with the whole line.
localparam int unsigned RestartCases = 7;
localparam int unsigned GapSlow = 24;  // cycles between two beats of a slow refill

// Waits until the refill of line `l` has been handed over; returns its MSHR.
task automatic wait_refill_of(line_t l, string what, output int unsigned m);
  longint t0;
  t0 = cycle;
  while (!rf_mshr_of.exists(
      l
  )) begin
    @(posedge clk);
    if (cycle - t0 > StallLimit) begin
      fail($sformatf("%s: no refill of line %h in %0d cycles", what, l, StallLimit));
      dump_state();
      finish();
    end
  end
  m = rf_mshr_of[l];
endtask

// Waits until the directed requests queued so far are accepted.
task automatic wait_accepted();
  while (dir_q.size() > 0 || holding) @(posedge clk);
endtask

// Words of line position `pos` (a beat).
function automatic logic [WordsPerLine-1:0] beat_words(int unsigned pos);
  logic [WordsPerLine-1:0] m;
  m = '0;
  for (int unsigned i = 0; i < BeatWords; i++) m[(pos%MemBeats)*BeatWords+i] = 1'b1;
  return m;
endfunction

task automatic t_restart();
  int unsigned n_ok;
  quiet_profile();
  strict_early = 1'b1;
  n_ok = 0;
  for (int unsigned c = 0; c < RestartCases; c++) begin
    line_t l;
    axl_req_t r;
    int unsigned m;
    int unsigned crit;
    logic [OffW-1:0] off;
    logic [WordsPerLine-1:0] need;
    bm_rf_t rf;
    rsp_log_t prim;
    bit have_prim;
    longint t_need;
    bit need_last;  // a needed word is in the beat that arrives last
    string what;
    quiet_profile();
    l = fresh_line(gen.set_of(gen.conflict[0][0]) + 9 + c, 100 + c);
    off = OffW'($urandom_range(LineBytes - 1));
    crit = bm_beat_of(off);
    case (c)
      0: begin
        what = "the words of the critical beat";
        need = beat_words(crit);
      end
      1: begin
        what = "one word";
        need = '0;
        need[off[OffW-1:3]] = 1'b1;
      end
      2: begin
        what = "the critical beat and the next";
        need = beat_words(crit) | beat_words(crit + 1);
      end
      3: begin
        what = "the whole line";
        need = '1;
      end
      4: begin
        what = "a word of the beat before the critical one";
        need = '0;
        need[off[OffW-1:3]] = 1'b1;
        need[((crit+MemBeats-1)%MemBeats)*BeatWords] = 1'b1;
      end
      5: begin
        what = "the critical beat, beats back to back";
        need = beat_words(crit);
      end
      default: begin
        what = "a primary and secondary read targets";
        need = beat_words(crit);
      end
    endcase
    bm_gap_lo = (c == 5) ? 0 : GapSlow;
    bm_gap_hi = bm_gap_lo;
    bm_interleave = 1'b0;
    bm_hold = 1'b1;
    clear_logs();
    rsp_log.delete();
    log_rsp = 1'b1;
    r = mk(AXL_OP_READ, l, '0);
    r.addr[OffW-1:0] = off;
    r.need_words = need;
    dir_q.push_back(r);
    wait_accepted();
    if (c == 6) begin
      for (int unsigned k = 0; k < 2; k++) begin
        r = mk(AXL_OP_READ, l, '0);
        r.addr[OffW-1:0] = off ^ OffW'(8 * (k + 1));
        r.need_words = '1;
        dir_q.push_back(r);
      end
      wait_accepted();
    end
    wait_refill_of(l, "early restart", m);
    bm_act[m].due = cycle + 2;
    @(negedge clk);
    bm_hold = 1'b0;
    if (c == 6) begin
      // A third read once the primary is answered, while the later beats are still to come.
      while (rsp_log.size() == 0) @(posedge clk);
      r = mk(AXL_OP_READ, l, '0);
      r.need_words = '1;
      dir_q.push_back(r);
    end
    wait_answered({"early restart: ", what});
    wait_quiet({"early restart: ", what});
    log_rsp = 1'b0;
    if (!rf_hist.exists(l) || rf_hist[l].size() == 0) begin
      fail($sformatf("early restart, %s: no refill of line %h completed", what, l));
      continue;
    end
    rf = rf_hist[l][$];
    have_prim = 1'b0;
    foreach (rsp_log[i]) begin
      if (rsp_log[i].line == l && rsp_log[i].op == AXL_OP_READ && rsp_log[i].off == off &&
          (!have_prim || rsp_log[i].t_acc < prim.t_acc)) begin
        prim = rsp_log[i];
        have_prim = 1'b1;
      end
    end
    if (!have_prim) begin
      fail($sformatf("early restart, %s: the read of line %h was not answered", what, l));
      continue;
    end
    t_need = rf.t_ref;
    need_last = 1'b0;
    for (int unsigned i = 0; i < MemBeats; i++) begin
      int unsigned pos;
      pos = (rf.crit + i) % MemBeats;
      if ((need & beat_words(pos)) != '0) begin
        if (rf.t_pos[pos] > t_need) t_need = rf.t_pos[pos];
        if (i == MemBeats - 1) need_last = 1'b1;
      end
    end
    $display("early restart, %s (offset %0d, need %b, %0d beats, critical beat %0d): %s", what,
             off, need, MemBeats, rf.crit,
             $sformatf(
                 "answered %0d cycles after its last needed beat, %0d cycles %s the last beat",
                 prim.t_rsp - t_need,
                 (prim.t_rsp < rf.t_last) ? rf.t_last - prim.t_rsp : prim.t_rsp - rf.t_last,
                 (prim.t_rsp < rf.t_last) ? "before" : "after"));
    if (prim.resp != AXL_RESP_OKAY) begin
      fail($sformatf("early restart, %s: read answered %s", what, prim.resp.name()));
    end
    if (prim.t_rsp - t_need < longint'(CritLatMin) || prim.t_rsp - t_need > longint'(CritLatMax))
    begin
      fail($sformatf(
           "early restart, %s: read answered %0d cycles after its last needed beat, %s %0d to %0d",
           what,
           prim.t_rsp - t_need,
           "the specification gives",
           CritLatMin,
           CritLatMax
           ));
    end else if (!need_last && rf.t_last - t_need > longint'(CritLatMax) &&
                 prim.t_rsp >= rf.t_last) begin
      fail($sformatf(
           "early restart, %s: read answered at cycle %0d, not before the last beat at %0d",
           what,
           prim.t_rsp,
           rf.t_last
           ));
    end else begin
      n_ok++;
    end
    if (c == 6) begin
      int unsigned n_sec;
      n_sec = 0;
      foreach (rsp_log[i]) begin
        if (rsp_log[i].line != l || rsp_log[i].t_acc == prim.t_acc) continue;
        n_sec++;
        if (rsp_log[i].t_rsp <= rf.t_last) begin
          fail($sformatf(
               "early restart: read of line %h at offset %0d answered at cycle %0d, %s %0d",
               l,
               rsp_log[i].off,
               rsp_log[i].t_rsp,
               "before the FILL; the last beat came at",
               rf.t_last
               ));
        end
      end
      if (n_sec != 3) fail($sformatf("early restart: %0d other reads answered, expected 3", n_sec));
    end
    expect_refill(l, 1, {"early restart: ", what});
  end
  quiet_profile();
  strict_early = 1'b0;
  $display("early restart checks done: %0d of %0d cases within the bounds", n_ok, RestartCases);
endtask
