// Test fill_merge of the bank testbench, a task of tb_axl_bank_body (included in its module
// scope; it uses the body's state, requests and checks).
// Merged write bytes win over refill beats (doc/bank.rst, "Write merging into an MSHR whose fill
// is arriving"; doc/mem_mgr.rst, "Early restart"): a partial write allocates a line (an MSHR
// with pending bytes and no read target), a second partial write to the same line is accepted,
// and the refill's beats, back to back, start MergeSweep different numbers of cycles after that
// acceptance, so that the write's merge falls before, between, in the same cycle as and after
// the beat writes of the bytes it covers; in half of the cases a third write follows once two
// beats have arrived. A read after the install must return the reference line (every byte
// written by the three writes, the memory's bytes elsewhere), and the line is refilled once.
localparam int unsigned MergeSweep = 12;

task automatic t_fill_merge();
  quiet_profile();
  for (int unsigned d = 0; d < MergeSweep; d++) begin
    line_t l;
    int unsigned m;
    longint t2;
    quiet_profile();
    l = fresh_line(gen.set_of(gen.conflict[1][0]) + 11 + d, 120 + d);
    bm_hold = 1'b1;
    clear_logs();
    dir_q.push_back(mk(AXL_OP_WRITE, l, '0));
    wait_refill_of(l, "fill merge", m);
    dir_q.push_back(mk(AXL_OP_WRITE, l, '0));
    wait_accepted();
    t2 = last_acc_t;
    @(negedge clk);
    if (!bm_act.exists(m)) begin
      fail($sformatf("fill merge: the beats of line %h were sent while held", l));
      continue;
    end
    bm_act[m].due = t2 + longint'(d);
    bm_act[m].gap_lo = 0;
    bm_act[m].gap_hi = 0;
    bm_hold = 1'b0;
    if (d % 2 == 1) begin
      while (bm_act.exists(m) && bm_act[m].sent < 2) @(posedge clk);
      dir_q.push_back(mk(AXL_OP_WRITE, l, '0));
      wait_accepted();
    end
    wait_answered("fill merge");
    wait_quiet("fill merge");
    expect_refill(l, 1, "fill merge");
    // The reference compare of the read (whole line) is the check.
    one_req(mk(AXL_OP_READ, l, '0), "fill merge: read back");
  end
  quiet_profile();
  $display("fill merge checks done: %0d beat timings", MergeSweep);
endtask
