// Test inj of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its module
// scope; it uses the body's state, requests and checks).
// Error injection through inj_i (doc/bank.rst, "Errors"): an armed data injection flips
// codeword bit `bitpos` (and `bitpos + 1` with `dbl`) of word `word` in the next write of the
// data array, inj_done_o pulses in the cycle after that write; a single flip is then corrected
// and reported with the syndrome of that bit, a double flip poisons the word. A tag injection
// at (set, way) flips a bit of the next tag write of that way and is reported as a corrected
// tag error. A command for another bank is ignored.
task automatic inj_cmd(bit tag, bit dbl, int unsigned bank, bit at_sw, int unsigned set,
                       int unsigned way, int unsigned word, int unsigned bitpos);
  @(negedge clk);
  inj = '0;
  inj.valid = 1'b1;
  inj.tag = tag;
  inj.dbl = dbl;
  inj.bank = BankW'(bank);
  inj.at_setway = at_sw;
  inj.set = 16'(set);
  inj.way = WayW'(way);
  inj.word = 3'(word);
  inj.bitpos = 7'(bitpos);
  n_inj_done = 0;
  @(negedge clk);
  inj.valid = 1'b0;
endtask

task automatic t_inj();
  line_t l;
  int unsigned w;
  int unsigned word;
  int unsigned bp;
  int unsigned bits[$];
  set_test("inj");
  make_resident(1'b0, l, w);
  if (w == NoWay) return;
  // A command for another bank is ignored (only with more than one bank).
  if (Cfg.NumBanks > 1) begin
    inj_cmd(1'b0, 1'b0, (BankIdx + 1) % Cfg.NumBanks, 1'b0, 0, 0, 0, 0);
    one(wr(l, '1, '0));
    if (n_inj_done != 0) fail("an injection for another bank was performed");
    one(rd(l, '0));
    expect_no_recs("injection for another bank");
  end
  // Single data bit at {set, way} of the line.
  word = $urandom_range(WordsPerLine - 1);
  bp   = $urandom_range(71);
  inj_cmd(1'b0, 1'b0, BankIdx, 1'b1, set_of(l), w, word, bp);
  if (n_inj_done != 0) fail("inj_done_o before the write");
  one(wr(l, '1, '0));
  if (n_inj_done != 1) fail($sformatf("single data injection: %0d inj_done pulses", n_inj_done));
  errq.delete();
  one(rd(l, '0));
  bits.delete();
  bits.push_back(bp);
  expect_recs("injected single data bit", AXL_ERR_DATA_CORR, l, w, 1'b1, data_code.syndrome(bits),
              1, 1);
  expect_no_recs("injected single data bit");
  // Double data bit: the word is poisoned.
  word = $urandom_range(WordsPerLine - 1);
  bp   = $urandom_range(70);
  inj_cmd(1'b0, 1'b1, BankIdx, 1'b1, set_of(l), w, word, bp);
  one(wr(l, '1, '0));
  if (n_inj_done != 1) fail($sformatf("double data injection: %0d inj_done pulses", n_inj_done));
  errq.delete();
  poisoned[l] = WordsPerLine'(1) << word;
  one(rd(l, '0));
  bits.delete();
  bits.push_back(bp);
  bits.push_back(bp + 1);
  expect_recs("injected double data bits", AXL_ERR_DATA_UNCORR, l, w, 1'b1, data_code.syndrome(bits
              ), 1, 1);
  expect_no_recs("injected double data bits");
  // A full-line write replaces the poisoned line: no record from it or from the read after it.
  one(wr(l, '1, '0));
  if (poisoned.exists(l)) fail("testbench: a full-line write left the model's poison");
  expect_no_recs("full-line write over the injected double data bits");
  one(rd(l, '0));
  expect_no_recs("read after the full-line write over the injected double data bits");
  // Single tag bit of the way: the next tag write of (set, way) is the dirty bit of a write hit
  // on the clean line after a clean.
  one(maint(AXL_OP_CLEAN, l));
  bp = $urandom_range(TagW - 1);
  inj_cmd(1'b1, 1'b0, BankIdx, 1'b1, set_of(l), w, 0, bp);
  one(wr(l, part_strb(), '0));
  if (n_inj_done != 1) fail($sformatf("tag injection: %0d inj_done pulses", n_inj_done));
  errq.delete();
  one(rd(l, '0));
  expect_recs("injected tag bit", AXL_ERR_TAG_CORR, l, w, 1'b0, '0, 1, 1);
  expect_no_recs("injected tag bit");
  errq.delete();
endtask
