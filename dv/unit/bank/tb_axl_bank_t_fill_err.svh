// Test fill_err of the bank testbench, a task of tb_axl_bank_body (included in its module scope;
// it uses the body's state, requests and checks).
// Failed refills (doc/bank.rst, MSHR file, "Fill error"; architecture, "Error responses"): the
// line is not installed, every target is answered with the refill's response (merged over its
// beats: DECERR over SLVERR), and a write-back entry is taken only when the MSHR holds pending
// write bytes, whose write-back then carries exactly those bytes and strobes.
// Cases with a primary read (its words in the critical beat) and two secondary reads, beats
// FailGap cycles apart: the critical beat SLVERR (every target SLVERR); the last beat DECERR
// (the primary, answered from the critical beat before the error arrives, OKAY; the others
// DECERR); the first beat SLVERR and the last DECERR (the primary SLVERR, the secondary targets
// DECERR). No write-back follows, and the next read of the line refills it and is answered OKAY.
// Every case first cleans each way of its set by set and way, so that the allocation's victim is
// invalid or clean and is not written back (S3 action ALLOC): the write-backs seen are the
// failed fill's alone.
// Case with pending bytes: a partial write allocates the line, a read joins as a secondary
// target, every beat answers DECERR: the read gets DECERR, the write's bytes are written back
// once with its strobes, and a read of the line refills it with those bytes.
localparam int unsigned FailGap = 16;

task automatic t_fill_err();
  quiet_profile();
  strict_early = 1'b1;
  for (int unsigned c = 0; c < 4; c++) begin
    line_t l;
    axl_req_t r;
    axl_req_t w;
    int unsigned m;
    logic [OffW-1:0] off;
    axl_resp_e fin;
    axl_resp_e prim_exp;  // the primary read: the response merged over the beats up to its own
    int unsigned n_sec;
    string what;
    quiet_profile();
    l = fresh_line(gen.set_of(gen.conflict[2][0]) + 13 + c, 140 + c);
    // The allocation of `l` takes a victim way of its set, and a dirty victim is written back
    // (S3 action ALLOC). Earlier checks may leave dirty lines in this set (the sets of the
    // directed checks lie at fixed offsets from random hot sets and may coincide: the wait checks
    // write lines of theirs), so every way of it is cleaned first: the victim is then invalid or
    // clean, never written back, and every write-back after clear_logs() is the failed fill's.
    for (int unsigned wy = 0; wy < Ways; wy++) begin
      if (csr.spm_ways[wy]) continue;
      one_req(mk_setway(AXL_OP_CLEAN, l, WayW'(wy), 1'b0, '0), "failed refill: set clean");
    end
    off = OffW'($urandom_range(LineBytes - 1));
    bm_gap_lo = FailGap;
    bm_gap_hi = FailGap;
    bm_interleave = 1'b0;
    bm_hold = 1'b1;
    clear_logs();
    rsp_log.delete();
    log_rsp = 1'b1;
    if (c < 3) begin
      r = mk(AXL_OP_READ, l, '0);
      r.addr[OffW-1:0] = off;
      r.need_words = beat_words(bm_beat_of(off));
      dir_q.push_back(r);
      wait_accepted();
      for (int unsigned k = 0; k < 2; k++) begin
        r = mk(AXL_OP_READ, l, '0);
        r.addr[OffW-1:0] = off ^ OffW'(8 * (k + 1));
        dir_q.push_back(r);
      end
    end else begin
      w = mk(AXL_OP_WRITE, l, '0);
      dir_q.push_back(w);
      wait_accepted();
      r = mk(AXL_OP_READ, l, '0);
      r.addr[OffW-1:0] = off;
      dir_q.push_back(r);
    end
    wait_accepted();
    wait_refill_of(l, "failed refill", m);
    repeat (4) @(posedge clk);
    @(negedge clk);
    for (int unsigned i = 0; i < MemBeats; i++) bm_act[m].rresp[i] = AXL_RESP_OKAY;
    case (c)
      0: begin
        what = "critical beat SLVERR";
        bm_act[m].rresp[0] = AXL_RESP_SLVERR;
        fin = AXL_RESP_SLVERR;
        prim_exp = AXL_RESP_SLVERR;
      end
      1: begin
        what = "last beat DECERR";
        bm_act[m].rresp[MemBeats-1] = AXL_RESP_DECERR;
        fin = AXL_RESP_DECERR;
        prim_exp = AXL_RESP_OKAY;
      end
      2: begin
        what = "first beat SLVERR, last beat DECERR";
        bm_act[m].rresp[0] = AXL_RESP_SLVERR;
        bm_act[m].rresp[MemBeats-1] = AXL_RESP_DECERR;
        fin = AXL_RESP_DECERR;
        prim_exp = AXL_RESP_SLVERR;
      end
      default: begin
        what = "every beat DECERR, pending write bytes";
        for (int unsigned i = 0; i < MemBeats; i++) bm_act[m].rresp[i] = AXL_RESP_DECERR;
        fin = AXL_RESP_DECERR;
        prim_exp = AXL_RESP_DECERR;
      end
    endcase
    bm_act[m].due = cycle + 1;
    bm_hold = 1'b0;
    wait_answered({"failed refill: ", what});
    wait_quiet({"failed refill: ", what});
    log_rsp = 1'b0;
    // Responses: every secondary read target answered with the refill's response; the primary,
    // answered from its critical beat, with the response merged over the beats up to it (OKAY
    // when the error comes on a later beat: doc/bank.rst, MSHR file).
    n_sec   = 0;
    foreach (rsp_log[i]) begin
      if (rsp_log[i].line != l || rsp_log[i].op != AXL_OP_READ) continue;
      if (c < 3 && rsp_log[i].off == off) begin
        if (rsp_log[i].resp != prim_exp) begin
          fail($sformatf(
               "failed refill, %s: primary read answered %s, expected %s",
               what,
               rsp_log[i].resp.name(),
               prim_exp.name()
               ));
        end
      end else begin
        n_sec++;
        if (rsp_log[i].resp != fin) begin
          fail($sformatf(
               "failed refill, %s: read target at offset %0d answered %s, expected %s",
               what,
               rsp_log[i].off,
               rsp_log[i].resp.name(),
               fin.name()
               ));
        end
      end
    end
    if (n_sec != ((c < 3) ? 2 : 1)) begin
      fail($sformatf("failed refill, %s: %0d read targets answered", what, n_sec));
    end
    if (c < 3) begin
      expect_wb(l, 0, {"failed refill without pending bytes: ", what});
    end else begin
      if (wb_log.size() != 1 || wb_log[0] != l) begin
        fail($sformatf(
             "failed refill with pending bytes: %0d write-backs, expected one of line %h",
             wb_log.size(),
             l
             ));
      end else if (wb_strb_log[0] != w.wstrb) begin
        fail($sformatf(
             "failed refill with pending bytes: write-back strobes %h, the write's %h",
             wb_strb_log[0],
             w.wstrb
             ));
      end else begin
        for (int unsigned by = 0; by < LineBytes; by++) begin
          if (w.wstrb[by] && wb_data_log[0][8*by+:8] !== w.wdata[8*by+:8]) begin
            fail($sformatf(
                 "failed refill with pending bytes: write-back byte %0d is %h, written %h",
                 by,
                 wb_data_log[0][8*by+:8],
                 w.wdata[8*by+:8]
                 ));
            break;
          end
        end
      end
    end
    // Not installed: the next read refills the line and is answered OKAY with the reference.
    clear_logs();
    one_req(mk(AXL_OP_READ, l, '0), "failed refill: read again");
    expect_refill(l, 1, {"failed refill, read again: ", what});
    if (last_rsp.resp != AXL_RESP_OKAY) begin
      fail($sformatf("failed refill, %s: read again answered %s", what, last_rsp.resp.name()));
    end
    $display("failed refill check done: %s", what);
  end
  quiet_profile();
  strict_early = 1'b0;
endtask
