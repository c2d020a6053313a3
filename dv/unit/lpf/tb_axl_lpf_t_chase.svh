// Pointer-chase cases of the list prefetcher bench: a random permutation of more lines than
// the cache holds, recorded and then replayed (REPLAY_RECORD, so that the new list replaces the
// old one); the new list replayed with one recorded miss in eight absent (REPLAY_RECORD again),
// then the list that pass wrote (not on Gateway, for run time); two
// engines at once; pause/resume and save/restore mid-list; reset with an engine active.
// Included in tb_axl_lpf_body.
//
// A visit waits for the previous one: MissLat cycles after a DEMAND_MISS, HitLat after a
// PF_HIT, and after an INFLIGHT_HIT until the prefetch is answered plus HitLat. The unit-level
// coverage figure is the fraction of visits of a replay whose line had a list prefetch issued
// before the visit (PF_HIT or INFLIGHT_HIT); it is printed as a PERF line and has no target of
// its own (the top-level figures are those of perf_list_prefetch).

localparam int unsigned ChaseLines = CacheLines + CacheLines / 4;
localparam int unsigned ChaseSpan = 2 * ChaseLines;  // lines of the window the chase draws from
localparam int unsigned ChaseListLen = ChaseLines / EntriesPerLine + 2;
// Lines of the chases of the two-engine and pause cases (the cache size plays no part there).
localparam int unsigned ShortLines = (ChaseLines / 2 < 2048) ? ChaseLines / 2 : 2048;
localparam int unsigned PfLatLo = 80;  // prefetch answer latency during a chase replay, as a
localparam int unsigned PfLatHi = 120;  // miss to memory

int unsigned cov_hit[NumEngines];
int unsigned cov_full[NumEngines];  // visits that found the line resident (PF_HIT)
int unsigned cov_visits[NumEngines];

// Window of the chase of engine e: ChaseSpan lines from page data_pg(e) (whole pages).
task automatic bind_chase(int unsigned e, int unsigned d);
  bind_eng(e, e, data_pg(e) + 28'h100000, (ChaseSpan + 63) / 64, list_base(e, 0), list_base(e, 1),
           ChaseListLen, d);
endtask

function automatic line_t chase_lo(int unsigned e);
  return line_t'({data_pg(e) + 28'h100000, 6'd0});
endfunction

// One pass of the chase c on engine e's port, visits `first` to `last - 1`; `skip_absent`
// leaves out the marked visits. Stops early when `stop_at` > 0 and that many visits were made.
task automatic chase_pass(int unsigned e, tb_axl_lpf_chase c, bit skip_absent,
                          int unsigned first = 0, int unsigned last = 0);
  axl_pf_event_e k;
  line_t l;
  longint t;
  if (last == 0) last = c.seq.size();
  for (int unsigned i = first; i < last; i++) begin
    if (skip_absent && c.absent[i]) continue;
    l = c.seq[i];
    k = access (l, e, 3'd0);
    cov_visits[e]++;
    case (k)
      AXL_PFE_PF_HIT: begin
        cov_hit[e]++;
        cov_full[e]++;
        pfl.delete(l);
        wait_cycles(HitLat);
      end
      AXL_PFE_INFLIGHT_HIT: begin
        cov_hit[e]++;
        t = pf_done[l];
        pfl.delete(l);
        while (cycle < t) @(posedge clk);
        wait_cycles(HitLat);
      end
      default: wait_cycles(MissLat);
    endcase
  end
endtask

task automatic perf_line(int unsigned e, string what);
  real   pct;
  string s;
  pct = (cov_visits[e] == 0) ? 0.0 : 100.0 * real'(cov_hit[e]) / real'(cov_visits[e]);
  s = $sformatf(
      "PERF lpf_unit_coverage %s engine %0d %s: %0.1f%% of %0d visits",
      CfgName,
      e,
      what,
      pct,
      cov_visits[e]
  );
  s = {
    s,
    $sformatf(
        " had a list prefetch issued ahead, %0.1f%% found it resident",
        100.0 * real'(cov_full[e]) / real'((cov_visits[e] == 0) ? 1 : cov_visits[e])
    )
  };
  s = {s, $sformatf(" (depth %0d; unit level, no target of its own)", eng[e].depth())};
  $display("%s", s);
  cov_hit[e] = 0;
  cov_full[e] = 0;
  cov_visits[e] = 0;
endtask

// Record pass: every visit misses; the misses are paced 3 cycles apart (the unit does not
// depend on the pace of a record pass).
task automatic chase_record(int unsigned e, tb_axl_lpf_chase c, bit sel);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, sel));
  foreach (c.seq[i]) begin
    void'(access (c.seq[i], e, 3'd0));
    wait_cycles(3);
  end
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "chase recorded");
endtask

task automatic chase_replay(int unsigned e, tb_axl_lpf_chase c, bit sel, axl_lpf_mode_e mode,
                            bit skip_absent, string what);
  command(e, mk_cmd(LPF_CMD_START, mode, sel));
  settle(e, 4);
  lat_lo = PfLatLo;
  lat_hi = PfLatHi;
  chase_pass(e, c, skip_absent);
  lat_lo = 8;
  lat_hi = 40;
  settle(e);
  check_status(e, {what, ": end of pass"});
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, {what, ": stopped"});
  perf_line(e, what);
  pfl.delete();
endtask

// -------------------------------------------------------------------------------------------
task automatic t_chase();
  tb_axl_lpf_chase c;
  int unsigned e;
  e = 0;
  c = new();
  c.draw(chase_lo(e), ChaseSpan, ChaseLines);
  bind_chase(e, 8);
  chase_record(e, c, 1'b0);
  // Pass 2 replays buffer 0 and records into buffer 1; STOP flips sel to 1.
  chase_replay(e, c, 1'b0, LPF_MODE_REPLAY_RECORD, 1'b0, "replay-record pass");
  if (status[e].sel !== 1'b1) fail("sel did not flip at the end of the REPLAY_RECORD pass");
  // Pass 3 replays the list recorded during pass 2 (the new list, buffer 1), with one
  // recorded miss in eight absent, and records the list without them into buffer 0.
  c.mark_absent(8);
  $display("chase: %0d lines, %0d absent on the later passes", c.seq.size(), c.n_absent());
  chase_replay(e, c, 1'b1, LPF_MODE_REPLAY_RECORD, 1'b1, "new list, one in eight absent");
  if (eng[e].n_match_miss != 0) begin
    // Not a design check: the model's own count (synchronisation kept through the window).
    fail($sformatf("one in eight absent: the model counted %0d misses of match", eng[e].n_match_miss
         ));
  end
  // Pass 4 replays the list written in pass 3 (left out where the chase is long: Gateway).
  if (ChaseLines <= 8192) begin
    chase_replay(e, c, 1'b0, LPF_MODE_REPLAY, 1'b1, "replay of the list without the absent");
  end
  bind_default(e);
endtask

// -------------------------------------------------------------------------------------------
// Two engines on two ports at once, each with its own window, list and chase.
task automatic t_two_engines();
  tb_axl_lpf_chase c[2];
  if (NumEngines < 2) return;
  for (int unsigned e = 0; e < 2; e++) begin
    c[e] = new();
    c[e].draw(chase_lo(e), ChaseSpan, ShortLines);
    bind_chase(e, 6 + 4 * e);
  end
  fork
    chase_record(0, c[0], 1'b0);
    chase_record(1, c[1], 1'b0);
  join
  fork
    chase_replay(0, c[0], 1'b0, LPF_MODE_REPLAY_RECORD, 1'b0, "two engines");
    chase_replay(1, c[1], 1'b0, LPF_MODE_REPLAY_RECORD, 1'b0, "two engines");
  join
  bind_default(0);
  bind_default(1);
endtask

// -------------------------------------------------------------------------------------------
// Pause/resume and save/restore in the middle of a chase replay.
task automatic t_chase_pause();
  tb_axl_lpf_chase c;
  int unsigned e;
  int unsigned n;
  axl_lpf_cmd_t r;
  e = 0;
  c = new();
  n = ShortLines;
  c.draw(chase_lo(e), ChaseSpan, n);
  bind_chase(e, 10);
  chase_record(e, c, 1'b0);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY_RECORD, 1'b0));
  settle(e, 4);
  chase_pass(e, c, 1'b0, 0, n / 3);
  command(e, mk_cmd(LPF_CMD_PAUSE));
  settle(e);
  check_status(e, "chase paused");
  // A segment with other accesses: discarded while paused.
  for (int unsigned i = 0; i < 20; i++) begin
    void'(access (chase_lo(e) + line_t'(ChaseSpan - 1 - i), e, 3'd0));
    wait_cycles(5);
  end
  command(e, mk_cmd(LPF_CMD_RESUME));
  chase_pass(e, c, 1'b0, n / 3, 2 * n / 3);
  // Save, stop, restore into the same engine, resume.
  command(e, mk_cmd(LPF_CMD_PAUSE));
  settle(e);
  check_status(e, "chase paused for save");
  r = mk_cmd(LPF_CMD_RESTORE, status[e].mode, status[e].sel);
  r.play_line = status[e].play_line;
  r.play_slot = status[e].play_slot;
  r.rec_line = status[e].rec_line;
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  command(e, r);
  settle(e);
  check_status(e, "chase restored");
  command(e, mk_cmd(LPF_CMD_RESUME));
  settle(e, 4);
  chase_pass(e, c, 1'b0, 2 * n / 3, n);
  settle(e);
  check_status(e, "chase after restore");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  perf_line(e, "pause, resume, save and restore");
  pfl.delete();
  bind_default(e);
endtask

// -------------------------------------------------------------------------------------------
// Reset with engines active (a replay-record chase on engine 0, a record pass on the last
// engine): afterwards every status field is at its reset value, nothing is requested, and a
// new record and replay work.
task automatic t_reset_active();
  tb_axl_lpf_chase c;
  int unsigned e;
  int unsigned l;
  line_t ls[$];
  e = 0;
  l = NumEngines - 1;
  c = new();
  c.draw(chase_lo(e), ChaseSpan, 400);
  bind_chase(e, 8);
  chase_record(e, c, 1'b0);
  if (l != e) bind_default(l, 16, 4);
  rand_lines(l, 200, ls);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY_RECORD, 1'b0));
  if (l != e) command(l, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  settle(e, 4);
  fork
    chase_pass(e, c, 1'b0);
    begin
      if (l != e) begin
        foreach (ls[i]) begin
          void'(access (ls[i], l, 3'd0));
          wait_cycles(2);
        end
      end
    end
  join_none
  wait_cycles(3000 + ($urandom % 2000));
  if (eng[e].state != LPF_ST_RUN) fail("reset case: engine 0 no longer running at the reset");
  do_reset(3);
  disable fork;
  evq.delete();
  wait_cycles(20);
  for (int unsigned i = 0; i < NumEngines; i++) begin
    if (status[i] !== '0) fail($sformatf("engine %0d status after a reset: %p", i, status[i]));
    checks++;
  end
  if (fl.size() != 0) fail("requests after the reset without a command");
  cov_hit[e] = 0;
  cov_full[e] = 0;
  cov_visits[e] = 0;
  bind_default(e, 16, 6);
  rand_lines(e, 60, ls);
  record_list(e, ls);
  replay_steps(e, ls, 1'b0, LPF_MODE_REPLAY);
  if (l != e) bind_default(l);
endtask
