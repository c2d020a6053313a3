// Test spm_move of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its module
// scope; it uses the body's state, requests and checks).
// Scratchpad move at run time (doc/registers.rst "Scratchpad split with drain", as it
// reaches the bank): partition masks lose the ways W, the lines in W are cleaned and
// invalidated by set and way, then W becomes scratchpad.
// Syndrome of a word stored with the poison mark (doc/bank.rst, "Errors": Hamming syndrome 73 with
// odd overall parity).
localparam logic [7:0] StaleMarkSyn = 8'hc9;

task automatic t_spm_move();
  logic [MaxWays-1:0] wmask;
  logic [MaxWays-1:0] all;
  int unsigned wlist[$];
  int unsigned tsets[$];
  int unsigned nw;
  line_t x;
  int unsigned w0;
  int unsigned id_ci;
  set_test("spm_move");
  all = '0;
  for (int unsigned w = 0; w < Ways; w++) all[w] = 1'b1;
  nw = (Ways / 4 > 1) ? $urandom_range(Ways / 4, 1) : 1;
  wmask = '0;
  while (unsigned'($countones(wmask)) < nw) wmask[$urandom_range(Ways-1)] = 1'b1;
  for (int unsigned w = 0; w < Ways; w++) if (wmask[w]) wlist.push_back(w);
  $display("spm_move: ways %h to the scratchpad", wmask);
  // Test sets, full of lines, most of them dirty.
  tsets.push_back(0);
  tsets.push_back(Sets - 1);
  while (tsets.size() < 6) begin
    int unsigned s;
    bit dup;
    s   = $urandom_range(Sets - 2, 1);
    dup = 1'b0;
    foreach (tsets[i]) if (tsets[i] == s) dup = 1'b1;
    if (!dup) tsets.push_back(s);
  end
  foreach (tsets[i]) begin
    for (int unsigned k = 0; k < Ways; k++) begin
      line_t l;
      l = new_line(tsets[i]);
      if ($urandom_range(3) == 0) void'(rd(l, '0));
      else void'(wr(l, ($urandom_range(1) == 0) ? '1 : part_strb(), '0));
    end
  end
  wait_quiet();
  // A miss of partition 1 reserves way w0 of W and waits for its fill, which is held.
  w0 = wlist[$urandom_range(unsigned'(wlist.size())-1)];
  set_part_ways(1, WayOne << w0);
  bm_hold = 1'b1;
  x = new_line(tsets[0]);
  void'(wr(x, part_strb(), 3'd1));
  wait_answered();
  cycles(20);
  // Step 1: no partition may allocate into W any more.
  for (int unsigned p = 0; p < MaxParts; p++) begin
    logic [MaxWays-1:0] m;
    m = (p == 1) ? (all & ~wmask) : (csr.part_ways[p] & ~wmask);
    set_part_ways(p, m);
  end
  // Lines left in W still hit, for reads and writes.
  begin
    int unsigned s;
    int unsigned n_ref;
    s = tsets[1];
    tag_read(s);
    n_ref = unsigned'(refill_log.size());
    for (int unsigned w = 0; w < Ways; w++) begin
      if (wmask[w] && tag_acc_rd[w][ValidBit]) begin
        void'(rd(line_from_tag(s, tag_acc_rd[w]), '0));
        void'(wr(line_from_tag(s, tag_acc_rd[w]), part_strb(), '0));
      end
    end
    wait_answered();
    if (unsigned'(refill_log.size()) != n_ref) fail("a line left in a moved way did not hit");
  end
  // The clean and invalidate of the reserved way waits for the install, then writes back.
  wb_log.delete();
  id_ci = maint_setway(AXL_OP_CLEAN_INVAL, tsets[0], w0);
  cycles(60);
  if (res_resp.exists(id_ci)) begin
    fail("clean and invalidate of a way reserved by an MSHR answered before its install");
  end
  bm_hold = 1'b0;
  wait_quiet();
  begin
    line_t wl[$];
    data_t wd[$];
    int unsigned wx;
    wl.push_back(x);
    wd.push_back(ref_mem.read(x));
    expect_wbs("clean and invalidate of the reserved way", wl, wd);
    find_way(x, wx);
    if (wx != NoWay)
      fail($sformatf("line %h still in way %0d after its clean and invalidate", x, wx));
  end
  // Step 2 is the wait above (the bank is idle). Step 3: every set, every way of W.
  begin
    line_t wl  [$];
    data_t wd  [$];
    line_t keep[$];
    for (int unsigned s = 0; s < Sets; s++) begin
      tag_read(s);
      for (int unsigned w = 0; w < Ways; w++) begin
        if (tag_acc_rd[w][ValidBit]) begin
          line_t l;
          l = line_from_tag(s, tag_acc_rd[w]);
          if (!wmask[w]) keep.push_back(l);
          else if (tag_acc_rd[w][DirtyBit]) begin
            wl.push_back(l);
            wd.push_back(ref_mem.read(l));
          end
        end
      end
    end
    $display("spm_move: %0d dirty lines in the moved ways, %0d lines kept", wl.size(), keep.size());
    if (wl.size() == 0) fail("no dirty line in the moved ways: the race is not exercised");
    wb_log.delete();
    for (int unsigned s = 0; s < Sets; s++) begin
      foreach (wlist[i]) void'(maint_setway(AXL_OP_CLEAN_INVAL, s, wlist[i]));
    end
    wait_quiet();
    expect_wbs("clean and invalidate of the moved ways", wl, wd);
    for (int unsigned s = 0; s < Sets; s++) begin
      tag_read(s);
      foreach (wlist[i]) begin
        if (tag_acc_rd[wlist[i]][ValidBit]) begin
          fail($sformatf("set %0d way %0d valid after its clean and invalidate", s, wlist[i]));
        end
      end
    end
    // Step 5: the ways become scratchpad.
    @(negedge clk);
    csr.spm_ways = wmask;
    cycles(longint'(CsrDelay));
    // Lines in the other ways are unharmed and still hit.
    begin
      int unsigned n_ref;
      n_ref = unsigned'(refill_log.size());
      foreach (keep[i]) void'(rd(keep[i], '0));
      wait_quiet();
      if (unsigned'(refill_log.size()) != n_ref) fail("a line of a way kept in the cache missed");
    end
  end
  // Scratchpad writes, then reads, of the moved ways in the test sets; DECERR elsewhere.
  foreach (tsets[i]) begin
    foreach (wlist[j]) begin
      void'(spm(1'b1, tsets[i], wlist[j], '1));
      void'(spm(1'b1, tsets[i], wlist[j], part_strb()));
    end
  end
  foreach (tsets[i]) foreach (wlist[j]) void'(spm(1'b0, tsets[i], wlist[j], '0));
  for (int unsigned w = 0; w < Ways; w++) begin
    if (!wmask[w]) void'(spm(1'b0, tsets[0], w, '0));
  end
  wait_quiet();
  // Cache traffic in the test sets never allocates into the scratchpad ways.
  foreach (tsets[i]) begin
    for (int unsigned k = 0; k < 2 * Ways; k++) begin
      line_t l;
      l = new_line(tsets[i]);
      if (k[0]) void'(wr(l, part_strb(), 3'($urandom_range(Cfg.NumParts - 1))));
      else void'(rd(l, 3'($urandom_range(Cfg.NumParts - 1))));
    end
  end
  wait_quiet();
  foreach (tsets[i]) begin
    tag_read(tsets[i]);
    foreach (wlist[j]) begin
      if (tag_acc_rd[wlist[j]][ValidBit]) begin
        fail($sformatf("cache line allocated into scratchpad way %0d of set %0d", wlist[j], tsets[i]
             ));
      end
    end
  end
  foreach (tsets[i]) foreach (wlist[j]) void'(spm(1'b0, tsets[i], wlist[j], '0));
  wait_quiet();
  // The scrubber checks scratchpad lines too.
  begin
    int unsigned s;
    int unsigned word;
    int unsigned bits[$];
    bit found;
    s = tsets[$urandom_range(unsigned'(tsets.size())-1)];
    word = $urandom_range(WordsPerLine - 1);
    pick_bits(1, WordBits, bits);
    data_flip(s, w0, word, bits);
    errq.delete();
    set_scrub(1'b1, 2);
    begin
      longint t0;
      t0 = cycle;
      found = 1'b0;
      while (!found && cycle - t0 < longint'(Sets * Ways) * 20 + 2000) begin
        @(posedge clk);
        foreach (errq[i]) begin
          if (errq[i].kind == AXL_ERR_DATA_CORR && 32'(errq[i].way) == w0) found = 1'b1;
        end
      end
    end
    set_scrub(1'b0, 2);
    wait_quiet();
    if (!found)
      fail($sformatf("scrubber did not find the error of scratchpad set %0d way %0d", s, w0));
    begin
      axl_err_rec_t keep[$];
      foreach (errq[i]) begin
        // A slot of a moved way that no scratchpad write covered since the move still holds the
        // stored bits of the cache line invalidated there, poison marks included (invalidation
        // drops the line, not the array bits), and the scrubber reports such a word.
        if (errq[i].kind == AXL_ERR_DATA_UNCORR && wmask[errq[i].way] &&
            errq[i].syndrome == StaleMarkSyn) begin
          continue;
        end
        if (errq[i].kind == AXL_ERR_DATA_CORR && 32'(errq[i].way) == w0) begin
          if (errq[i].syndrome != data_code.syndrome(bits)) begin
            fail($sformatf(
                 "scratchpad scrub record syndrome %h, expected %h",
                 errq[i].syndrome,
                 data_code.syndrome(
                     bits
                 )
                 ));
          end
        end else begin
          keep.push_back(errq[i]);
        end
      end
      errq = keep;
    end
    expect_no_recs("scrub of a scratchpad line");
    check_data_stored(s, w0, spm_mem[spm_key(s, w0)], "scratchpad line corrected in place");
    void'(spm(1'b0, s, w0, '0));
    wait_quiet();
    expect_no_recs("scratchpad read after the scrub");
  end
  // The ways go back to the cache: scratchpad accesses get DECERR, the cache allocates there.
  @(negedge clk);
  csr.spm_ways = '0;
  cycles(longint'(CsrDelay));
  spm_mem.delete();
  spm_known.delete();
  for (int unsigned p = 0; p < MaxParts; p++) set_part_ways(p, all);
  foreach (wlist[j]) void'(spm(1'b0, tsets[0], wlist[j], '0));
  for (int unsigned k = 0; k < 2 * Ways; k++) void'(wr(new_line(tsets[1]), part_strb(), '0));
  wait_quiet();
  begin
    bit any;
    tag_read(tsets[1]);
    any = 1'b0;
    foreach (wlist[j]) if (tag_acc_rd[wlist[j]][ValidBit]) any = 1'b1;
    if (!any) fail("no cache line allocated into the returned ways");
  end
  expect_no_recs("scratchpad move");
endtask
