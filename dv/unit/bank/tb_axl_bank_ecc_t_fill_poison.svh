// Test fill_poison of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its
// module scope; it uses the body's state, requests and checks).
// Poison from memory (doc/mem_mgr.rst, "Fill beat interface", field poison; doc/bank.rst,
// "Errors", Fill and Writes; architecture, "Poison and error containment"): the DRAM model
// returns one or two words of a line poisoned on their beats. A read miss answers OKAY with
// rsp.poison naming exactly those words (the other words' data checked), one AXL_ERR_MEM_READ
// record of the line from the fill (source AXL_ESRC_FILL, the first poisoned word) is reported,
// and each such word is stored with the poison mark; a second read names them again. On that
// resident line an 8-byte write of a whole poisoned word, then two writes that together cover
// the line, leave every poisoned word poisoned and marked; a full-line write (all 64 strobes)
// clears them, and the line is stored with the written data and plain check bits. The rule is
// judged per request at an MSHR install too: a partial write miss whose strobes cover one
// poisoned word whole and another in part installs both poisoned; two partial writes sent
// back to back that together cover a poisoned word whole leave it poisoned; a partial write
// followed back to back by a full-line write installs no poison; a full-line write miss
// allocates without a refill and installs no poison.
// Takes the AXL_ERR_MEM_READ records of line `l`: exactly one, from the fill, naming word `first`
// when `chk_word` is set; with `chk_word` clear, at most one (whether a fill reports the poison
// that a full-line write merged into its MSHR replaced is not specified). Records of other
// kinds stay.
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

// Checks that every word of `p` of line `l` (resident, way `w`) is stored with the poison mark.
task automatic check_all_marked(line_t l, int unsigned w, logic [WordsPerLine-1:0] p, string what);
  for (int unsigned k = 0; k < WordsPerLine; k++) begin
    if (p[k]) check_marked(set_of(l), w, k, what);
  end
endtask

// Reads line `l` and checks that its response names exactly the words of `p` poisoned (the
// model checks it too; this check names the step).
task automatic read_poison(line_t l, logic [WordsPerLine-1:0] p, string what);
  one(rd(l, '0));
  if (last_rsp.poison !== p) begin
    fail($sformatf("%s: read of line %h: rsp.poison %b, expected %b", what, l, last_rsp.poison, p));
  end
endtask

// Strobes of bytes [lo, hi] of a line.
function automatic strb_t range_strb(int unsigned lo, int unsigned hi);
  strb_t s;
  s = '0;
  for (int unsigned b = lo; b <= hi; b++) s[b] = 1'b1;
  return s;
endfunction

task automatic t_fill_poison();
  line_t l;
  int unsigned w;
  logic [WordsPerLine-1:0] p;
  int unsigned a;
  int unsigned b;
  int unsigned id;
  int unsigned n_ref;
  int unsigned set0;
  strb_t s;
  line_t lines[$];
  set_test("fill_poison");
  // Each line of this test in a set of its own, so that none evicts another.
  set0 = $urandom_range(Sets - 1);
  // A read miss of a line with poisoned words: the model expects rsp.poison == p.
  l = new_line(set0);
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
  check_all_marked(l, w, p, "poisoned refill");
  expect_no_recs("poisoned refill");
  // A second read names the same words; each access reports the uncorrectable words.
  one(rd(l, '0));
  expect_recs("read of a line refilled with poisoned words", AXL_ERR_DATA_UNCORR, l, w, 1'b0, '0, 1,
              1);
  expect_no_recs("read of a line refilled with poisoned words");
  // A write hit of all eight bytes of the first poisoned word leaves it poisoned.
  a = first_word(p);
  one(wr(l, word_strb(a, 8), '0));
  errq.delete();
  read_poison(l, p, "after a write of the whole poisoned word");
  check_all_marked(l, w, p, "after a write of the whole poisoned word");
  // Two write hits that together cover the whole line leave every poisoned word poisoned.
  one(wr(l, range_strb(0, LineBytes / 2 - 1), '0));
  one(wr(l, range_strb(LineBytes / 2, LineBytes - 1), '0));
  errq.delete();
  read_poison(l, p, "after two writes that together cover the line");
  check_all_marked(l, w, p, "after two writes that together cover the line");
  expect_recs("read after two writes that together cover the line", AXL_ERR_DATA_UNCORR, l, w, 1'b0,
              '0, 1, 1);
  expect_no_recs("read after two writes that together cover the line");
  // A full-line write hit clears the poison of every word; it replaces the line and reports
  // nothing.
  one(wr(l, '1, '0));
  expect_no_recs("full-line write hit over poisoned words");
  read_poison(l, '0, "after a full-line write");
  expect_no_recs("read after a full-line write");
  check_data_stored(set_of(l), w, ref_mem.read(l), "full-line write over poisoned words");
  // Pending write bytes: the write covers word a whole and word b in part before the fill;
  // both are installed poisoned.
  l = new_line((set0 + 1) % Sets);
  p = pick_poison(2);
  a = first_word(p);
  b = first_word(p & ~(WordsPerLine'(1) << a));
  s = word_strb(a, 8) | word_strb(b, 3);
  dram_poison[l] = p;
  poisoned[l] = p;
  one(wr(l, s, '0));
  lines.push_back(l);
  expect_mem_read_rec("poisoned refill under a pending write", l, 1'b1, first_word(p));
  errq.delete();
  read_poison(l, p, $sformatf(
              "refill with words %0d and %0d poisoned under a write of all of word %0d", a, b, a));
  find_way(l, w);
  if (w != NoWay) check_all_marked(l, w, p, "refill under a pending write");
  errq.delete();
  // Two partial writes sent back to back, the low and the high half of poisoned word a (merged
  // into one MSHR, or the second a hit after the install: the rule is the same), then a write
  // of a part of word b: both words stay poisoned.
  l = new_line((set0 + 2) % Sets);
  p = pick_poison(2);
  a = first_word(p);
  b = first_word(p & ~(WordsPerLine'(1) << a));
  dram_poison[l] = p;
  poisoned[l] = p;
  id = wr(l, word_strb(a, 4), '0);
  id = wr(l, word_strb(a, 8) & ~word_strb(a, 4), '0);
  id = wr(l, word_strb(b, 5), '0);
  one(id);
  lines.push_back(l);
  expect_mem_read_rec("poisoned refill under writes covering a word", l, 1'b1, first_word(p));
  errq.delete();
  read_poison(l, p, $sformatf("refill under two writes that together cover word %0d", a));
  find_way(l, w);
  if (w != NoWay) check_all_marked(l, w, p, "refill under two writes covering a word");
  errq.delete();
  // A partial write miss, then back to back a full-line write of the same line: the line is
  // installed with no word poisoned.
  l = new_line((set0 + 3) % Sets);
  p = pick_poison(2);
  dram_poison[l] = p;
  poisoned[l] = p;
  id = wr(l, word_strb(first_word(p), 8), '0);
  id = wr(l, '1, '0);
  one(id);
  lines.push_back(l);
  expect_mem_read_rec("refill under a full-line write", l, 1'b0, 0);
  expect_no_recs("partial write and full-line write of a line poisoned in memory");
  read_poison(l, '0, "partial write and full-line write of a line poisoned in memory");
  expect_no_recs("read after a full-line write merged before the refill");
  find_way(l, w);
  if (w != NoWay) check_data_stored(set_of(l), w, ref_mem.read(l), "full-line write at install");
  // A full-line write miss allocates without a refill: no poison of memory is installed.
  l = new_line((set0 + 4) % Sets);
  p = pick_poison(2);
  dram_poison[l] = p;
  poisoned[l] = p;
  n_ref = unsigned'(refill_log.size());
  one(wr(l, '1, '0));
  lines.push_back(l);
  if (unsigned'(refill_log.size()) != n_ref) fail("full-line write miss refilled its line");
  read_poison(l, '0, "full-line write miss of a line poisoned in memory");
  expect_no_recs("full-line write miss of a line poisoned in memory");
  // Every line is dirty: a clean and invalidate writes each back with its poisoned words,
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
