// Test fill_poison of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its
// module scope; it uses the body's state, requests and checks).
// Poison from memory (doc/mem_mgr.rst, "Fill beat interface", field poison; doc/bank.rst,
// "Errors", Fill): the DRAM model returns one or two words of a line poisoned on their beats. A
// read miss answers OKAY with rsp.poison naming exactly those words (the other words' data
// checked), one AXL_ERR_MEM_READ record of the line from the fill (source AXL_ESRC_FILL, the
// first poisoned word) is reported, and each such word is stored with the poison mark; a second
// read names them again; a write covering one of them clears it. Then a partial write allocates
// a second line whose refill brings two poisoned words, the write covering the first whole and
// the second in part: the line is installed with only the second poisoned.
// Takes the AXL_ERR_MEM_READ records of line `l`: exactly one, from the fill, naming word `first`
// when `chk_word` is set; with `chk_word` clear, at most one (whether the fill reports poison
// that the pending writes replaced is not specified). Records of other kinds stay.
task automatic expect_mem_read_rec(string what, line_t l, bit chk_word, int unsigned first);
  int unsigned  n;
  axl_err_rec_t keep[$];
  n = 0;
  foreach (errq[i]) begin
    if (errq[i].kind == AXL_ERR_MEM_READ && errq[i].line == l) begin
      n++;
      if (errq[i].src != AXL_ESRC_FILL || (chk_word && 32'(errq[i].word) != first)) begin
        fail($sformatf(
             "%s: AXL_ERR_MEM_READ record with source %s word %0d, expected %s word %0d",
             what,
             errq[i].src.name(),
             errq[i].word,
             "AXL_ESRC_FILL",
             first
             ));
      end
    end else begin
      keep.push_back(errq[i]);
    end
  end
  errq = keep;
  if (n > 1 || (chk_word && n != 1)) begin
    fail($sformatf("%s: %0d AXL_ERR_MEM_READ records of line %h", what, n, l));
  end
endtask

// Lowest set word of a mask.
function automatic int unsigned first_word(logic [WordsPerLine-1:0] p);
  for (int unsigned k = 0; k < WordsPerLine; k++) if (p[k]) return k;
  return 0;
endfunction

// One or two distinct poisoned words.
function automatic logic [WordsPerLine-1:0] pick_poison(int unsigned n);
  logic [WordsPerLine-1:0] p;
  p = '0;
  while (unsigned'($countones(p)) < n) p[$urandom_range(WordsPerLine-1)] = 1'b1;
  return p;
endfunction

task automatic t_fill_poison();
  line_t l;
  int unsigned w;
  logic [WordsPerLine-1:0] p;
  int unsigned a;
  int unsigned b;
  strb_t s;
  line_t lines[$];
  set_test("fill_poison");
  // A read miss of a line with poisoned words: the model expects rsp.poison == p.
  l = new_line($urandom_range(Sets - 1));
  p = pick_poison($urandom_range(2, 1));
  dram_poison[l] = p;
  poisoned[l] = p;
  errq.delete();
  one(rd(l, '0));
  lines.push_back(l);
  expect_mem_read_rec("poisoned refill", l, 1'b1, first_word(p));
  find_way(l, w);
  if (w == NoWay) begin
    fail($sformatf("line %h with poisoned words not installed", l));
    return;
  end
  for (int unsigned k = 0; k < WordsPerLine; k++) begin
    if (p[k]) check_marked(set_of(l), w, k, "poisoned refill");
  end
  expect_no_recs("poisoned refill");
  // A second read names the same words; each access reports the uncorrectable words.
  one(rd(l, '0));
  expect_recs("read of a line refilled with poisoned words", AXL_ERR_DATA_UNCORR, l, w, 1'b0, '0, 1,
              1);
  expect_no_recs("read of a line refilled with poisoned words");
  // A write covering the first poisoned word replaces it.
  a = first_word(p);
  one(wr(l, word_strb(a, 8), '0));
  errq.delete();
  one(rd(l, '0));
  errq.delete();
  // Pending write bytes: the write covers word a whole and word b in part before the fill.
  l = new_line($urandom_range(Sets - 1));
  p = pick_poison(2);
  a = first_word(p);
  b = first_word(p & ~(WordsPerLine'(1) << a));
  s = word_strb(a, 8) | word_strb(b, 3);
  dram_poison[l] = p;
  poisoned[l] = p;
  one(wr(l, s, '0));
  lines.push_back(l);
  expect_mem_read_rec("poisoned refill under a pending write", l, 1'b0, 0);
  errq.delete();
  one(rd(l, '0));
  if (last_rsp.poison !== (WordsPerLine'(1) << b)) begin
    fail($sformatf(
         "refill with words %0d and %0d poisoned under a write covering word %0d: rsp.poison %b",
         a,
         b,
         a,
         last_rsp.poison
         ));
  end
  errq.delete();
  // Both lines are dirty: a clean and invalidate writes each back with its poisoned words,
  // reported as AXL_ERR_WB_UNCORR when any is left, and drops it.
  foreach (lines[i]) begin
    int unsigned wi;
    bit left;
    find_way(lines[i], wi);
    left = poisoned.exists(lines[i]) && poisoned[lines[i]] != '0;
    one(maint(AXL_OP_CLEAN_INVAL, lines[i]));
    expect_recs("clean of a dirty line refilled with poisoned words", AXL_ERR_WB_UNCORR, lines[i],
                wi, 1'b0, '0, left ? 1 : 0, left ? 1 : 0);
    expect_no_recs("clean of a dirty line refilled with poisoned words");
    poisoned.delete(lines[i]);
    dram_poison.delete(lines[i]);
  end
endtask
