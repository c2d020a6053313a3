// Directed cases of the list prefetcher bench: reset values, refusals, the event filter, the
// list format of the recorder, overflow, pause while recording, replay at several depths, the
// ready flag, the match window, the scratchpad window (list and entries), save and restore,
// dropped and failed prefetches, the credit rule. Included in tb_axl_lpf_body.

// Address plan: data windows from page DataPg + 4096 e, list buffers from ListBase + 2^24 e.
localparam logic [27:0] DataPg = 28'h0040000;
localparam logic [AddrW-1:0] ListBase = 40'h10_0000_0000;

function automatic logic [27:0] data_pg(int unsigned e);
  return DataPg + 28'(e * 4096);
endfunction

function automatic logic [AddrW-1:0] list_base(int unsigned e, int unsigned b);
  return ListBase + 40'(e) * 40'h100_0000 + 40'(b) * 40'h80_0000;
endfunction

// Line o of the data window of engine e.
function automatic line_t dline(int unsigned e, int unsigned o);
  return line_t'({data_pg(e), 6'd0}) + line_t'(o);
endfunction

// Default binding of engine e: its own port, 64 pages, buffers of `len` lines, depth d.
task automatic bind_default(int unsigned e, int unsigned len = 64, int unsigned d = 8);
  bind_eng(e, e, data_pg(e), 64, list_base(e, 0), list_base(e, 1), len, d);
endtask

// Records the lines `ls` on engine e (misses of its port, `gap` cycles apart) in a RECORD pass
// into buffer `sel`, then STOP.
task automatic record_list(int unsigned e, line_t ls[$], bit sel = 1'b0, int unsigned gap = 3);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, sel));
  foreach (ls[i]) begin
    void'(access (ls[i], e, 3'd0));
    wait_cycles(gap);
  end
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "record");
endtask

// Random distinct lines of the data window of engine e.
task automatic rand_lines(int unsigned e, int unsigned n, output line_t ls[$]);
  tb_axl_lpf_chase c;
  c = new();
  c.draw(dline(e, 0), 64 * 64, n);
  ls = {};
  foreach (c.seq[i]) ls.push_back(c.seq[i]);
endtask

// -------------------------------------------------------------------------------------------
task automatic t_reset_values();
  wait_cycles(10);
  for (int unsigned e = 0; e < NumEngines; e++) begin
    if (status[e] !== '0) fail($sformatf("engine %0d status after reset: %p", e, status[e]));
    checks++;
  end
  if (req_valid !== 1'b0) fail("request after reset without a command");
endtask

// -------------------------------------------------------------------------------------------
// Each refusal of START and RESTORE (specification, "Configuration checks"), and the state
// refusals of the other commands; a refused command changes nothing but `refused`.
task automatic t_refusals();
  axl_lpf_cmd_t c;
  int unsigned  e;
  e = 0;
  bind_default(e);
  command(e, mk_cmd(LPF_CMD_RESUME));
  settle(e, 4);
  check_status(e, "RESUME in IDLE");
  command(e, mk_cmd(LPF_CMD_PAUSE));
  settle(e, 4);
  check_status(e, "PAUSE in IDLE");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e, 4);
  check_status(e, "STOP in IDLE");
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RSVD));
  settle(e, 4);
  check_status(e, "START mode RSVD");
  if (NumEngines < 4) begin
    @(negedge clk);
    cfg[e].port = PortW'(NumEngines);
    command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD));
    settle(e, 4);
    check_status(e, "START port at NumPorts");
    // The mode is reported before the port.
    command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RSVD));
    settle(e, 4);
    check_status(e, "START mode RSVD and bad port");
    bind_default(e);
  end
  @(negedge clk);
  cfg[e].win_hi = cfg[e].win_lo - 1;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD));
  settle(e, 4);
  check_status(e, "START window hi below lo");
  @(negedge clk);
  cfg[e].win_hi = cfg[e].win_lo + 28'(WinMaxPages);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY));
  settle(e, 4);
  check_status(e, "START window of WinMaxPages + 1 pages");
  @(negedge clk);
  cfg[e].win_hi = cfg[e].win_lo + 28'(WinMaxPages - 1);
  cfg[e].lbuf[0].len = '0;
  // The window of exactly WinMaxPages pages is legal: the length is reported next.
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD));
  settle(e, 4);
  check_status(e, "START length zero");
  bind_default(e);
  @(negedge clk);
  cfg[e].lbuf[1].len = '0;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY_RECORD, 1'b0));
  settle(e, 4);
  check_status(e, "START REPLAY_RECORD, record buffer of length zero");
  // Buffer 1 unused in RECORD on buffer 0: taken.
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  settle(e, 4);
  check_status(e, "START RECORD with the unused buffer of length zero");
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  settle(e, 4);
  check_status(e, "START in RUN");
  c = mk_cmd(LPF_CMD_RESTORE, LPF_MODE_RECORD, 1'b0);
  command(e, c);
  settle(e, 4);
  check_status(e, "RESTORE in RUN");
  command(e, mk_cmd(LPF_CMD_RESUME));
  settle(e, 4);
  check_status(e, "RESUME in RUN");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "STOP of an empty record pass");
  bind_default(e);
  @(negedge clk);
  cfg[e].lbuf[0].base = cfg[e].lbuf[0].base | 40'h20;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
  settle(e, 4);
  check_status(e, "START unaligned base");
  @(negedge clk);
  cfg[e].lbuf[0].len = '0;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
  settle(e, 4);
  check_status(e, "START length zero and unaligned: length first");
  bind_default(e);
  @(negedge clk);
  cfg[e].lbuf[1].base = csr.spm_base - 40'h40;  // last line inside the window, first outside
  cfg[e].lbuf[1].len  = 16'd2;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b1));
  settle(e, 4);
  check_status(e, "START buffer across the scratchpad window's start");
  @(negedge clk);
  cfg[e].lbuf[1].base = csr.spm_base + 40'(Cfg.CacheBytes) - 40'h40;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b1));
  settle(e, 4);
  check_status(e, "START buffer across the scratchpad window's end");
  @(negedge clk);
  cfg[e].lbuf[1].base = 40'hff_ffff_ff00;
  cfg[e].lbuf[1].len  = 16'd5;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b1));
  settle(e, 4);
  check_status(e, "START buffer beyond the end of the map");
  @(negedge clk);
  cfg[e].lbuf[1].len = 16'd4;  // ends exactly at the map's last line
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b1));
  settle(e, 4);
  check_status(e, "START buffer ending at the map's last line");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "STOP, empty end line at the map's last lines");
  bind_default(e);
  // RESTORE positions outside the buffers: play_line at len, rec_line beyond len.
  c = mk_cmd(LPF_CMD_RESTORE, LPF_MODE_REPLAY, 1'b0);
  c.play_line = cfg[e].lbuf[0].len;
  command(e, c);
  settle(e, 4);
  check_status(e, "RESTORE play_line at len");
  c = mk_cmd(LPF_CMD_RESTORE, LPF_MODE_REPLAY_RECORD, 1'b0);
  c.rec_line = cfg[e].lbuf[1].len + 1;
  command(e, c);
  settle(e, 4);
  check_status(e, "RESTORE rec_line beyond len");
  c.rec_line  = cfg[e].lbuf[1].len;  // every line written: taken
  c.play_line = cfg[e].lbuf[0].len - 1;
  command(e, c);
  settle(e, 4);
  check_status(e, "RESTORE at the last lines");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "STOP after RESTORE at the last lines");
endtask

// -------------------------------------------------------------------------------------------
// Only events of the engine are recorded: the port, the partition when bound, the window, the
// list hint, the three kinds, reads only (specification, "Engine of an event", "Record").
task automatic t_filter();
  int unsigned e;
  line_t ls[$];
  axl_lpf_event_t ev;
  e = NumEngines - 1;
  bind_default(e);
  @(negedge clk);
  cfg[e].part_en = 1'b1;
  cfg[e].part = 3'd2;
  model_cfg();
  rand_lines(e, 40, ls);
  // Events while IDLE are discarded.
  void'(access (ls[0], e, 3'd2));
  wait_cycles(10);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  for (int unsigned i = 0; i < 40; i++) begin
    ev = '0;
    ev.pf.line = ls[i];
    ev.pf.part = 3'd2;
    ev.pf.pf_hint = LpfHint;
    ev.src = axl_src_e'(e);
    ev.pf.kind = axl_pf_event_e'(i % 3);
    case (i % 10)
      1: ev.src = axl_src_e'((e + 1) % 4);  // another port
      3: ev.pf.part = 3'd1;  // another partition
      4: ev.pf.pf_hint = axl_pf_hint_e'(i % 3);  // not the list hint
      5: ev.write = 1'b1;  // a write: not recorded
      6: ev.pf.line = dline(e, 64 * 64 + i);  // page above the window
      7: ev.pf.line = dline(e, 0) - line_t'(i + 1);  // page below the window
      8: ev.pf.kind = AXL_PFE_RSVD;
      9: ev.src = AXL_SRC_PF;  // not a port
      default: ;
    endcase
    raw_event(ev);
    wait_cycles(1 + (i % 3));
  end
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "filter");
  if (eng[e].rec_count != 8) fail($sformatf("filter: model recorded %0d", eng[e].rec_count));
  bind_default(e);
endtask

// -------------------------------------------------------------------------------------------
// List lines as the recorder writes them, for counts around the line size; overflow.
task automatic t_record_format();
  int unsigned e;
  int unsigned ns[$] = '{0, 1, 20, 21, 22, 42, 43, 64};
  line_t ls[$];
  e = 0;
  foreach (ns[k]) begin
    bind_default(e, 8);
    rand_lines(e, ns[k], ls);
    record_list(e, ls, 1'(k));
  end
  // A list of one line: 21 entries fill and end it; STOP writes nothing more.
  bind_default(e, 1);
  rand_lines(e, 21, ls);
  record_list(e, ls);
  // Overflow: two lines, 50 entries; 42 recorded, rec_ovf, nothing after.
  bind_default(e, 2);
  rand_lines(e, 50, ls);
  record_list(e, ls);
  if (!eng[e].rec_ovf || eng[e].rec_count != 42) fail("overflow case: model without overflow");
  // Back-to-back events (one per cycle) across a line boundary.
  bind_default(e, 8);
  rand_lines(e, 60, ls);
  record_list(e, ls, 1'b0, 1);
  bind_default(e);
endtask

// -------------------------------------------------------------------------------------------
// PAUSE while recording writes the open line without end; RESUME starts a new line; the list
// with a short line inside replays in order.
task automatic t_pause_record();
  int unsigned e;
  line_t ls[$];
  e = 0;
  bind_default(e, 16, 6);
  rand_lines(e, 40, ls);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  for (int unsigned i = 0; i < 10; i++) begin
    void'(access (ls[i], e, 3'd0));
    wait_cycles(3);
  end
  command(e, mk_cmd(LPF_CMD_PAUSE));
  // Events while paused are discarded.
  for (int unsigned i = 30; i < 35; i++) begin
    void'(access (ls[i], e, 3'd0));
    wait_cycles(2);
  end
  settle(e);
  check_status(e, "paused while recording");
  command(e, mk_cmd(LPF_CMD_RESUME));
  for (int unsigned i = 10; i < 30; i++) begin
    void'(access (ls[i], e, 3'd0));
    wait_cycles(3);
  end
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "record after resume");
  // Replay it: 30 entries over three lines (10, 20 not full: 21 + ... as written).
  replay_steps(e, ls[0:29], 1'b0, LPF_MODE_REPLAY);
endtask

// Replays the list of buffer sel on engine e with the demand accesses `ls` in order, checking
// the status and that every entry the engine may prefetch has left at each quiet point.
task automatic replay_steps(int unsigned e, line_t ls[$], bit sel, axl_lpf_mode_e mode,
                            int unsigned every = 5);
  command(e, mk_cmd(LPF_CMD_START, mode, sel));
  settle(e);
  check_status(e, "replay start");
  foreach (ls[i]) begin
    void'(access (ls[i], e, 3'd0));
    pfl.delete(ls[i]);
    wait_cycles(2);
    if (i % every == every - 1) begin
      settle(e, 10);
      check_status(e, $sformatf("replay after access %0d", i));
    end
  end
  settle(e);
  check_status(e, "replay end");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, "replay stopped");
  pfl.delete();
endtask

// -------------------------------------------------------------------------------------------
// Replay at depths 0, 1, 5, 16 and 31 (16 in use); skips of 1 to 7 entries and a miss of
// match (an entry 8 ahead); writes take part in matching.
task automatic t_replay_depth();
  int unsigned e;
  int unsigned ds[$] = '{0, 1, 5, 16, 31};
  line_t ls[$];
  line_t acc[$];
  e = 0;
  foreach (ds[k]) begin
    bind_default(e, 16, ds[k]);
    rand_lines(e, 100, ls);
    record_list(e, ls);
    acc.delete();
    for (int unsigned i = 0; i < 100; i++) begin
      acc.push_back(ls[i]);
      if (i % 17 == 5) i += 1 + (i % 7);  // skip 1 to 7 entries
    end
    acc.insert(20, ls[40]);  // 8 or more ahead: no match
    acc.insert(30, dline(e, 64 * 64 - 1));  // in the window, not in the list
    replay_steps(e, acc, 1'b0, LPF_MODE_REPLAY, 3 + k);
  end
  bind_default(e);
endtask

// -------------------------------------------------------------------------------------------
// ready stays clear until the first entries are loaded; a list shorter than the match window
// sets it once it is whole; an empty list (the end line alone) too.
task automatic t_ready();
  int unsigned e;
  line_t ls[$];
  longint t0;
  e = 0;
  bind_default(e, 16, 4);
  rand_lines(e, 50, ls);
  record_list(e, ls);
  hold_rd = 1'b1;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
  wait_cycles(60);
  if (status[e].ready !== 1'b0) fail("ready set with no list line answered");
  if (n_pf[e] != 0 && eng[e].last_iss >= 0) fail("prefetch before the list was read");
  checks++;
  hold_rd = 1'b0;
  t0 = cycle;
  while (!status[e].ready && cycle - t0 < 500) @(posedge clk);
  if (!status[e].ready) fail("ready not set 500 cycles after the list reads were answered");
  settle(e);
  check_status(e, "ready");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  // Short list
  rand_lines(e, 3, ls);
  record_list(e, ls);
  replay_steps(e, ls, 1'b0, LPF_MODE_REPLAY, 1);
  // Empty list
  ls.delete();
  record_list(e, ls);
  replay_steps(e, ls, 1'b0, LPF_MODE_REPLAY, 1);
endtask

// -------------------------------------------------------------------------------------------
// The list in the scratchpad window (SPM_WRITE, SPM_READ with the slot's bank and way; no list
// traffic toward DRAM); entries whose line is in the window are skipped without a request.
task automatic t_spm();
  int unsigned e;
  line_t ls[$];
  int unsigned dram0;
  e = 0;
  set_spm((NumWays > 2) ? NumWays / 2 : 1);
  bind_eng(e, e, data_pg(e), 64, csr.spm_base, csr.spm_base + 40'h40 * 40'(1 << (SelW + SetW)), 8,
           6);
  dram0 = mem.n_rd_dram + mem.n_wr_dram;
  rand_lines(e, 80, ls);
  record_list(e, ls);
  replay_steps(e, ls, 1'b0, LPF_MODE_REPLAY_RECORD);
  if (mem.n_rd_dram + mem.n_wr_dram != dram0)
    fail("list traffic to DRAM with the list in the window");
  if (mem.n_wr_win == 0 || mem.n_rd_win == 0) fail("no list access in the scratchpad window");
  checks++;
  // Entries in the scratchpad window: a window over the scratchpad pages and one DRAM page.
  bind_eng(e, e, 28'(csr.spm_base >> 12) - 28'd1, 2, list_base(e, 0), list_base(e, 1), 8, 8);
  ls.delete();
  for (int unsigned i = 0; i < 40; i++)
    ls.push_back(line_t'(csr.spm_base >> 6) - 64 + line_t'((i * 37) % 128));
  record_list(e, ls);
  replay_steps(e, ls, 1'b0, LPF_MODE_REPLAY, 4);
  set_spm(0);
  bind_default(e);
endtask

// -------------------------------------------------------------------------------------------
// Save and restore: a REPLAY_RECORD pass paused mid-list; the saved fields restored into
// another engine bound alike (or the same one) continue the pass where it paused.
task automatic t_save_restore();
  int unsigned e;
  int unsigned f;
  line_t ls[$];
  axl_lpf_cmd_t c;
  e = 0;
  f = (NumEngines > 1) ? 1 : 0;
  bind_default(e, 16, 6);
  rand_lines(e, 90, ls);
  record_list(e, ls);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY_RECORD, 1'b0));
  settle(e);
  for (int unsigned i = 0; i < 37; i++) begin
    void'(access (ls[i], e, 3'd0));
    pfl.delete(ls[i]);
    wait_cycles(4);
  end
  command(e, mk_cmd(LPF_CMD_PAUSE));
  settle(e);
  check_status(e, "paused for save");
  c = mk_cmd(LPF_CMD_RESTORE, status[e].mode, status[e].sel);
  c.play_line = status[e].play_line;
  c.play_slot = status[e].play_slot;
  c.rec_line = status[e].rec_line;
  // The saved copy of the record buffer: engine f binds the same buffers and window to port e.
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  @(negedge clk);
  cfg[f] = cfg[e];
  model_cfg();
  command(f, c);
  settle(f);
  check_status(f, "restored");
  command(f, mk_cmd(LPF_CMD_RESUME));
  settle(f);
  check_status(f, "resumed after restore");
  for (int unsigned i = 37; i < 90; i++) begin
    void'(access (ls[i], e, 3'd0));
    pfl.delete(ls[i]);
    wait_cycles(4);
    if (i % 9 == 0) begin
      settle(f, 10);
      check_status(f, "after restore");
    end
  end
  command(f, mk_cmd(LPF_CMD_STOP));
  settle(f);
  check_status(f, "stopped after restore");
  if (eng[f].n_match == 0) fail("save/restore: no match after the restore");
  pfl.delete();
  bind_default(e);
  if (f != e) bind_default(f);
endtask

// -------------------------------------------------------------------------------------------
// Prefetches answered with pf_drop are counted and not issued again; prefetches answered with
// an error change nothing in the engine (only list accesses are its errors).
task automatic t_pf_answers();
  int unsigned e;
  line_t ls[$];
  e = 0;
  bind_default(e, 16, 8);
  rand_lines(e, 80, ls);
  record_list(e, ls);
  drop_pct = 50;
  replay_steps(e, ls[0:39], 1'b0, LPF_MODE_REPLAY);
  drop_pct = 0;
  if (n_drop[e] == 0) fail("no prefetch was dropped");
  pf_resp = AXL_RESP_SLVERR;
  replay_steps(e, ls, 1'b0, LPF_MODE_REPLAY);
  pf_resp = AXL_RESP_DECERR;
  replay_steps(e, ls[0:29], 1'b0, LPF_MODE_REPLAY);
  pf_resp = AXL_RESP_OKAY;
endtask

// -------------------------------------------------------------------------------------------
// Credit rule: no prefetch to a bank whose free count is at the reserve; the engine waits (in
// list order) and continues when the count rises.
task automatic t_credit();
  int unsigned e;
  line_t ls[$];
  int unsigned n0;
  e = 0;
  bind_default(e, 16, 12);
  rand_lines(e, 60, ls);
  record_list(e, ls);
  @(negedge clk);
  for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = (MshrIdxW + 1)'(csr.pf_mshr_reserve);
  n0 = n_pf[e];
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
  wait_cycles(200);
  if (n_pf[e] != n0) fail($sformatf("%0d prefetches with every bank at its reserve", n_pf[e] - n0));
  checks++;
  @(negedge clk);
  for (int unsigned k = 0; k < NumBanks; k++) mshr_free[k] = (MshrIdxW + 1)'(NumMshr);
  settle(e);
  check_status(e, "credits back");
  // A reserve of 0 lets prefetches use every MSHR.
  @(negedge clk);
  csr.pf_mshr_reserve = 5'd0;
  for (int unsigned i = 0; i < 60; i++) begin
    void'(access (ls[i], e, 3'd0));
    pfl.delete(ls[i]);
    wait_cycles(3);
  end
  settle(e);
  check_status(e, "reserve 0");
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  @(negedge clk);
  csr.pf_mshr_reserve = 5'd1;
  pfl.delete();
endtask
