// Error cases of the list prefetcher bench (specification, "Errors"): a list read answered
// SLVERR or DECERR, a list read with a poisoned word, a list write answered SLVERR or DECERR, a
// bad list header (count above 21; count 0 without end), a list line in a scratchpad slot
// beyond the scratchpad ways. Each stops its engine in ERROR with the kind and the line, with
// nothing new requested after it, while another engine goes on; START from ERROR is taken.
// Included in tb_axl_lpf_body.

// A replay of engine e whose list line `bad` is answered with `a`; the other engine (when
// there is one) replays its own list meanwhile.
task automatic err_read_case(axl_ref_lpf_mem::err_e a, int unsigned bad, string what);
  int unsigned e;
  int unsigned o;
  line_t ls[$];
  line_t lo[$];
  e = 0;
  o = (NumEngines > 1) ? 1 : 0;
  bind_default(e, 16, 8);
  rand_lines(e, 90, ls);
  record_list(e, ls);
  if (o != e) begin
    bind_default(o, 16, 8);
    rand_lines(o, 60, lo);
    record_list(o, lo);
  end
  mem.err_rd[eng[e].buf_line(1'b0, bad)] = a;
  fork
    begin
      command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
      settle(e, 4);
      foreach (ls[i]) begin
        void'(access (ls[i], e, 3'd0));
        pfl.delete(ls[i]);
        wait_cycles(4);
      end
      settle(e);
      check_status(e, what);
      if (eng[e].state != LPF_ST_ERROR) fail({what, ": the model did not see the error"});
    end
    begin
      if (o != e) replay_steps(o, lo, 1'b0, LPF_MODE_REPLAY, 7);
    end
  join
  mem.clear_errors();
  // START is taken in ERROR and clears the error.
  replay_steps(e, ls[0:29], 1'b0, LPF_MODE_REPLAY);
  pfl.delete();
endtask

// A record pass of engine e whose list line `bad` is answered with `a`.
task automatic err_write_case(axl_ref_lpf_mem::err_e a, int unsigned bad, string what);
  int unsigned e;
  line_t ls[$];
  e = 0;
  bind_default(e, 16, 8);
  rand_lines(e, 100, ls);
  mem.err_wr[eng[e].buf_line(1'b0, bad)] = a;
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  foreach (ls[i]) begin
    void'(access (ls[i], e, 3'd0));
    wait_cycles(3);
  end
  command(e, mk_cmd(LPF_CMD_STOP));
  settle(e);
  check_status(e, what);
  if (eng[e].state != LPF_ST_ERROR) fail({what, ": the model did not see the error"});
  mem.clear_errors();
  command(e, mk_cmd(LPF_CMD_STOP));  // refused in ERROR
  settle(e, 4);
  check_status(e, {what, ", then STOP"});
  rand_lines(e, 30, ls);
  record_list(e, ls);
endtask

// A list whose line `bad` has header `hdr` (the lines before it as recorded).
task automatic err_format_case(logic [7:0] hdr, int unsigned bad, string what);
  int unsigned e;
  line_t ls[$];
  axl_ref_lpf_mem::data_t d;
  e = 0;
  bind_default(e, 16, 8);
  rand_lines(e, 100, ls);
  record_list(e, ls);
  d = mem.peek(eng[e].buf_line(1'b0, bad));
  d[63*8+:8] = hdr;
  void'(mem.write(eng[e].buf_line(1'b0, bad), d));
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
  settle(e, 4);
  foreach (ls[i]) begin
    void'(access (ls[i], e, 3'd0));
    pfl.delete(ls[i]);
    wait_cycles(4);
  end
  settle(e);
  check_status(e, what);
  if (eng[e].state != LPF_ST_ERROR) fail({what, ": the model did not see the error"});
  pfl.delete();
endtask

// A list buffer in a scratchpad slot beyond the scratchpad ways: nothing is sent.
task automatic err_spm_case();
  int unsigned e;
  logic [AddrW-1:0] b;
  e = 0;
  set_spm(1);
  b = csr.spm_base + 40'h40 * 40'(1 << (SelW + SetW));  // slot 1
  bind_eng(e, e, data_pg(e), 64, b, b, 4, 4);
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_REPLAY, 1'b0));
  pend_error(e, LPF_ERR_SPM_SLOT, line_t'(b >> 6), 0);
  settle(e);
  check_status(e, "list read in a scratchpad slot beyond the ways");
  command(e, mk_cmd(LPF_CMD_START, LPF_MODE_RECORD, 1'b0));
  void'(access (dline(e, 5), e, 3'd0));
  wait_cycles(5);
  command(e, mk_cmd(LPF_CMD_STOP));
  pend_error(e, LPF_ERR_SPM_SLOT, line_t'(b >> 6), 0);
  settle(e);
  check_status(e, "list write in a scratchpad slot beyond the ways");
  set_spm(0);
  bind_default(e);
endtask

task automatic t_errors();
  err_read_case(axl_ref_lpf_mem::LpfMemSlverr, 1, "list read SLVERR");
  err_read_case(axl_ref_lpf_mem::LpfMemDecerr, 0, "list read DECERR");
  err_read_case(axl_ref_lpf_mem::LpfMemPoison, 2, "list read poisoned");
  err_write_case(axl_ref_lpf_mem::LpfMemSlverr, 1, "list write SLVERR");
  err_write_case(axl_ref_lpf_mem::LpfMemDecerr, 0, "list write DECERR");
  err_format_case(8'd22, 1, "list header count 22");
  err_format_case(8'd0, 0, "list header count 0 without end");
  err_format_case(8'h7f, 2, "list header count 31, bits 6:5 set");
  err_spm_case();
endtask
