// Test data_uncorr of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its
// module scope; it uses the body's state, requests and checks).
// Double-bit data error, per 64-bit word (doc/bank.rst, "Errors"): a read answers OKAY with
// rsp.poison naming the word (the other words checked) and one AXL_ERR_DATA_UNCORR record; the
// word is stored again with the poison mark (its check bits XOR PoisonEcc); a partial write of
// the word keeps it poisoned, a full-line write replaces it (architecture, "Poison and error
// containment": the one write that clears poison); an atomic on a clean word is performed and
// answers the poison of the old line, an atomic on the poisoned word answers SLVERR and writes
// nothing; an invalidate drops the line with its poison. Then the reproductions at the bank
// boundary: a scratchpad line with word 5 poisoned, written in word 2 and then word 0, still
// names word 5, and so it does after an 8-byte write of word 5 itself; a full-line SPM_WRITE
// repairs it; a cache line with word 5 poisoned, a 4-byte write hit and then a single-bit upset
// of word 0, still names word 5 (and one more upset of the marked word keeps it
// uncorrectable).
localparam logic [DataEccW-1:0] PoisonEcc = 8'h49;  // poison mark (doc/bank.rst, "Errors")

// Word `k` of the line at {set, way} is stored with the poison mark.
task automatic check_marked(int unsigned set, int unsigned way, int unsigned k, string what);
  data_word_t m;
  logic [DataEccW-1:0] e;
  @(negedge clk);
  #1;
  m = data_peek(set, way);
  e = m[LineBits+DataEccW*k+:DataEccW] ^ DataEccW'(data_code.encode(m[64*k+:64]));
  if (e !== PoisonEcc) begin
    fail($sformatf(
         "%s: word %0d stored with check bits XOR code %h, the poison mark is %h",
         what,
         k,
         e,
         PoisonEcc
         ));
  end
endtask

// A write of line `l` whose strobes are `strb`.
function automatic int unsigned wr_strb(line_t l, strb_t strb);
  return wr(l, strb, '0);
endfunction

// An 8-byte atomic add at word `k` of `l`.
function automatic int unsigned amo_word(line_t l, int unsigned k);
  axl_req_t r;
  r = mk(AXL_OP_ATOMIC, l, '0);
  r.addr[OffW-1:0] = 6'(8 * k);
  r.amo_op = AXL_AMO_ADD;
  r.amo_size = 2'd3;
  r.amo_ret = 1'b1;
  r.wdata = rand_data();
  r.wstrb = '0;
  for (int unsigned b = 0; b < 8; b++) r.wstrb[8*k+b] = 1'b1;
  return send(r);
endfunction

function automatic strb_t word_strb(int unsigned k, int unsigned nbytes);
  strb_t s;
  s = '0;
  for (int unsigned b = 0; b < nbytes; b++) s[8*k+b] = 1'b1;
  return s;
endfunction

task automatic t_data_uncorr();
  line_t l;
  int unsigned w;
  int unsigned word;
  int unsigned other;
  int unsigned bits[$];
  int unsigned n_ref;
  int unsigned n_wb;
  set_test("data_uncorr");
  make_resident(1'b1, l, w);
  if (w == NoWay) return;
  word  = $urandom_range(WordsPerLine - 1);
  other = (word + 1 + $urandom_range(WordsPerLine - 2)) % WordsPerLine;
  pick_bits(2, WordBits, bits);
  data_flip(set_of(l), w, word, bits);
  errq.delete();
  poisoned[l] = WordsPerLine'(1) << word;
  one(rd(l, '0));
  expect_recs("read of a double-bit error", AXL_ERR_DATA_UNCORR, l, w, 1'b1, data_code.syndrome(bits
              ), 1, 1);
  expect_no_recs("read of a double-bit error");
  // The read found a fresh double-bit error: the line is written again with the mark.
  check_marked(set_of(l), w, word, "after the read of a double-bit error");
  one(rd(l, '0));
  expect_recs("second read", AXL_ERR_DATA_UNCORR, l, w, 1'b0, '0, 1, 1);
  expect_no_recs("second read");
  // Partial write of the poisoned word (four bytes) and a whole other word: still poisoned.
  one(wr_strb(l, word_strb(word, 4) | word_strb(other, 8)));
  one(rd(l, '0));
  // An atomic on a clean word is performed; on the poisoned word it answers SLVERR.
  one(amo_word(l, other));
  one(amo_word(l, word));
  one(rd(l, '0));
  check_marked(set_of(l), w, word, "after a partial write and atomics");
  // Every access may report the word again; nothing else.
  expect_recs("accesses to the poisoned word", AXL_ERR_DATA_UNCORR, l, w, 1'b0, '0, 0, 5);
  expect_no_recs("accesses to the poisoned word");
  // A full-line write replaces every word: the poison is gone, and neither the write (it
  // replaces the line, it does not read it) nor the read after it reports a record.
  one(wr_strb(l, '1));
  expect_no_recs("full-line write over a poisoned word");
  one(rd(l, '0));
  expect_no_recs("read after a full-line write");
  check_data_stored(set_of(l), w, ref_mem.read(l), "full-line write over a poisoned word");
  // Poison again, then an invalidate drops the line with its poison.
  pick_bits(2, WordBits, bits);
  data_flip(set_of(l), w, word, bits);
  poisoned[l] = WordsPerLine'(1) << word;
  one(rd(l, '0));
  n_wb = unsigned'(wb_log.size());
  one(maint(AXL_OP_INVAL, l));
  poisoned.delete(l);
  ref_mem.lines[l] = dram.read(l);
  if (unsigned'(wb_log.size()) != n_wb) fail("invalidate of the poisoned line wrote it back");
  expect_recs("read and invalidate", AXL_ERR_DATA_UNCORR, l, w, 1'b0, '0, 1, 2);
  expect_no_recs("invalidate");
  n_ref = unsigned'(refill_log.size());
  rehome(l, w);
  if (unsigned'(refill_log.size()) != n_ref + 1) fail("read after the invalidate not refilled");
  check_data_stored(set_of(l), w, ref_mem.read(l), "refill after the invalidate");
  one(rd(l, '0));
  expect_no_recs("reads after the invalidate");
  t_poison_repro();
endtask

// The reproductions of the poison mark issue at the bank boundary.
task automatic t_poison_repro();
  line_t l;
  int unsigned w;
  int unsigned set;
  int unsigned sw;
  int unsigned bits[$];
  set_test("poison_repro");
  // Cache line: word 5 double-bit, a 4-byte write hit of word 0, one flipped bit in word 0.
  make_resident(1'b1, l, w);
  if (w == NoWay) return;
  bits.delete();
  bits.push_back(3);
  bits.push_back(40);
  data_flip(set_of(l), w, 5, bits);
  poisoned[l] = WordsPerLine'(1) << 5;
  one(wr_strb(l, word_strb(0, 4)));
  one(rd(l, '0));
  check_marked(set_of(l), w, 5, "word 5 after a 4-byte write hit");
  bits.delete();
  bits.push_back($urandom_range(63));
  data_flip(set_of(l), w, 0, bits);
  one(rd(l, '0));
  // One more upset of the marked word itself keeps it uncorrectable.
  bits.delete();
  bits.push_back($urandom_range(WordBits - 1));
  data_flip(set_of(l), w, 5, bits);
  one(rd(l, '0));
  errq.delete();
  one(maint(AXL_OP_INVAL, l));
  poisoned.delete(l);
  ref_mem.lines[l] = dram.read(l);
  errq.delete();
  // Scratchpad line: the last way becomes scratchpad for this check.
  sw  = Ways - 1;
  set = $urandom_range(Sets - 1);
  one(maint_setway(AXL_OP_CLEAN_INVAL, set, sw));
  @(negedge clk);
  csr.spm_ways = '0;
  csr.spm_ways[sw] = 1'b1;
  cycles(longint'(CsrDelay));
  one(spm(1'b1, set, sw, '1));
  bits.delete();
  bits.push_back(7);
  bits.push_back(66);
  data_flip(set, sw, 5, bits);
  spm_poison[spm_key(set, sw)] = WordsPerLine'(1) << 5;
  one(spm(1'b1, set, sw, word_strb(2, 8)));
  one(spm(1'b1, set, sw, word_strb(0, 8)));
  one(spm(1'b0, set, sw, '0));
  if (last_rsp.poison !== (WordsPerLine'(1) << 5)) begin
    fail($sformatf(
         "scratchpad line, word 5 poisoned, then words 2 and 0 written: poison %b", last_rsp.poison
         ));
  end
  // A write of all eight bytes of word 5 leaves it poisoned (only a full-line write clears).
  one(spm(1'b1, set, sw, word_strb(5, 8)));
  one(spm(1'b0, set, sw, '0));
  if (last_rsp.poison !== (WordsPerLine'(1) << 5)) begin
    fail($sformatf(
         "scratchpad line, word 5 poisoned, then word 5 written whole: poison %b", last_rsp.poison
         ));
  end
  check_marked(set, sw, 5, "scratchpad word 5 after a write of the whole word");
  // Repaired by a full-line SPM_WRITE: no word poisoned, the written data read back.
  one(spm(1'b1, set, sw, '1));
  one(spm(1'b0, set, sw, '0));
  if (last_rsp.poison !== '0) begin
    fail($sformatf("scratchpad line after a full-line write: poison %b", last_rsp.poison));
  end
  errq.delete();
  @(negedge clk);
  csr.spm_ways = '0;
  cycles(longint'(CsrDelay));
  spm_poison.delete();
  spm_mem.delete();
  spm_known.delete();
endtask
