// Test inj_drain of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its
// module scope; it uses the body's state, requests and checks).
// An armed data injection meets a merge-buffer drain of its line's entry in the drain's own
// cycle (doc/bank.rst, "Errors", data array; "Write merge buffer"; doc/registers.rst, "Error
// injection"). A drain fires the injection unless, in the drain cycle, the entry is written
// again (a write merge or an atomic's line at S5, an atomic's word at S6) or dropped at S5, or
// the S4 operation makes the way invalid:
//   merge     three partial write hits of a dirty line back to back: the third merges at S5 in
//             the cycle its entry drains; the entry stays with the merged data
//   amo_line  a write hit, a read hit of another set, an atomic hit of the line: the atomic's
//             line reaches the entry at S5 in its drain cycle
//   amo_word  as amo_line with one more read hit behind the atomic, which keeps the array busy
//             in the atomic's S5 cycle: the entry drains while the atomic writes its word at S6
//   drop      a write hit, a read hit of another set, an invalidation of the line: its S5 drops
//             the entry in the entry's drain cycle (the array gets the line as it was)
//   evict     a write hit, a read hit of another set, a read miss of the line's set whose only
//             allowed way is the line's: the eviction's S5 pushes the victim from the entry and
//             drops it in the entry's drain cycle
//   inval     a write hit, two read hits of other sets, an invalidation of the line: the entry
//             drains while the invalidation writes the way invalid at S4
// Expected: in the three write cases the injection stays armed through the coincident drain and
// fires on the entry's next drain (inj_done_o one cycle after it), so the array holds the line
// with every write merged and the flipped bit, and a read corrects it and reports
// AXL_ERR_DATA_CORR with the bit's syndrome; in the drop and inval cases it stays armed (no
// inj_done_o), the array holds the drained line without a flipped bit, and it fires on the next
// write of the way, the install of a refill of the line, which a read then reports; in the evict
// case the victim is written back with the write merged and the injection fires on the install
// of the new line in that way (inj_done_o one cycle after the FILL, not after the drain). A
// passive monitor records drains (obs_wmb_drain with the data array's own write address), writes
// ordered at S5 (obs_wr_valid, obs_wr_line), maintenance operations and evictions at S5
// (obs_maint, obs_evict), FILLs at S4 (obs_fill) and inj_done_o pulses; a case whose
// coincidence never occurred fails.
typedef enum int unsigned {
  DrMerge,
  DrAmoLine,
  DrAmoWord,
  DrDrop,
  DrEvict,
  DrInval
} dr_case_e;

bit dmon_on;  // the monitor records events
longint dmon_drain_c[$];  // cycles of merge-buffer drains
int unsigned dmon_drain_a[$];  // the {set, way} address each drain writes
longint dmon_wr_c[$];  // cycles of writes ordered at S5
line_t dmon_wr_l[$];  // and their lines
longint dmon_mnt_c[$];  // cycles of maintenance operations at S5
longint dmon_evict_c[$];  // cycles of dirty victims pushed at S5
longint dmon_fill_c[$];  // cycles of FILLs at S4
longint dmon_inj_c[$];  // cycles of inj_done_o pulses

// Samples after the inputs of the cycle and the body's own observation (at the falling edge
// plus two time units): registered outputs and observation points of the cycle ending at the
// next rising edge.
always @(negedge clk) begin : p_drain_mon
  #3;
  if (dmon_on && rst_n) begin
    if (u_dut.obs_wmb_drain === 1'b1) begin
      if (!(u_dut.u_data.u_ram.gen_flops.acc_req === 1'b1 &&
            u_dut.u_data.u_ram.gen_flops.acc_we === 1'b1)) begin
        fail("obs_wmb_drain in a cycle without a data array write");
      end
      dmon_drain_c.push_back(cycle);
      dmon_drain_a.push_back(32'(u_dut.u_data.u_ram.gen_flops.acc_addr));
    end
    if (u_dut.obs_wr_valid === 1'b1) begin
      dmon_wr_c.push_back(cycle);
      dmon_wr_l.push_back(u_dut.obs_wr_line);
    end
    if (u_dut.obs_maint === 1'b1) dmon_mnt_c.push_back(cycle);
    if (u_dut.obs_evict === 1'b1) dmon_evict_c.push_back(cycle);
    if (u_dut.obs_fill === 1'b1) dmon_fill_c.push_back(cycle);
    if (inj_done === 1'b1) dmon_inj_c.push_back(cycle);
  end
end

function automatic void dmon_clear();
  dmon_drain_c.delete();
  dmon_drain_a.delete();
  dmon_wr_c.delete();
  dmon_wr_l.delete();
  dmon_mnt_c.delete();
  dmon_evict_c.delete();
  dmon_fill_c.delete();
  dmon_inj_c.delete();
endfunction

// A drain of data address `a` was recorded in cycle `c`.
function automatic bit dmon_drained(int unsigned a, longint c);
  foreach (dmon_drain_c[i]) if (dmon_drain_c[i] == c && dmon_drain_a[i] == a) return 1'b1;
  return 1'b0;
endfunction

// A FILL was recorded at S4 in cycle `c`.
function automatic bit dmon_filled(longint c);
  foreach (dmon_fill_c[i]) if (dmon_fill_c[i] == c) return 1'b1;
  return 1'b0;
endfunction

// Cycle of the n-th (from 1) write of line `l` ordered at S5, or -1.
function automatic longint dmon_wr_cycle(line_t l, int unsigned n);
  int unsigned k;
  k = 0;
  foreach (dmon_wr_c[i]) begin
    if (dmon_wr_l[i] == l) begin
      k++;
      if (k == n) return dmon_wr_c[i];
    end
  end
  return -1;
endfunction

// The stored array word of a line `d`, every word with its check bits, and with `flip` the
// codeword bit `bp` of word `word` inverted (bits 0 to 63 data, 64 + k check bit k).
function automatic data_word_t dr_stored(data_t d, bit flip, int unsigned word, int unsigned bp);
  data_word_t m;
  for (int unsigned k = 0; k < WordsPerLine; k++) begin
    m[64*k+:64] = d[64*k+:64];
    m[LineBits+DataEccW*k+:DataEccW] = DataEccW'(data_code.encode(d[64*k+:64]));
  end
  if (flip) begin
    if (bp < 64) m[64*word+bp] = ~m[64*word+bp];
    else m[LineBits+DataEccW*word+bp-64] = ~m[LineBits+DataEccW*word+bp-64];
  end
  return m;
endfunction

task automatic dr_check_stored(int unsigned set, int unsigned way, data_word_t exp, string what);
  data_word_t m;
  @(negedge clk);
  #1;
  m = data_peek(set, way);
  for (int unsigned k = 0; k < WordsPerLine; k++) begin
    if (m[64*k+:64] !== exp[64*k+:64] ||
        m[LineBits+DataEccW*k+:DataEccW] !== exp[LineBits+DataEccW*k+:DataEccW]) begin
      fail($sformatf(
           "%s: stored word %0d of {set %0d, way %0d} is %h check %h, expected %h check %h",
           what,
           k,
           set,
           way,
           m[64*k+:64],
           m[LineBits+DataEccW*k+:DataEccW],
           exp[64*k+:64],
           exp[LineBits+DataEccW*k+:DataEccW]
           ));
    end
  end
endtask

// A clean resident line of a set other than `avoid`.
task automatic dr_other_line(int unsigned avoid, output line_t l);
  int unsigned set;
  int unsigned w;
  set = $urandom_range(Sets - 2);
  if (set >= avoid) set++;
  l = new_line(set);
  one(rd(l, '0));
  find_way(l, w);
  if (w == NoWay) fail($sformatf("line %h not resident after its read", l));
endtask

// A read of `l` reports the injected bit of word `word` as corrected, once, with its syndrome.
task automatic dr_read_reports(line_t l, int unsigned w, int unsigned word, int unsigned bp,
                               string what);
  int unsigned bits[$];
  errq.delete();
  one(rd(l, '0));
  foreach (errq[i]) begin
    if (errq[i].kind == AXL_ERR_DATA_CORR && errq[i].line == l && 32'(errq[i].word) != word) begin
      fail($sformatf("%s: AXL_ERR_DATA_CORR names word %0d, injected %0d", what, errq[i].word, word
           ));
    end
  end
  bits.push_back(bp);
  expect_recs(what, AXL_ERR_DATA_CORR, l, w, 1'b1, data_code.syndrome(bits), 1, 1);
  expect_no_recs(what);
endtask

task automatic t_inj_drain_case(dr_case_e kind);
  line_t l;
  line_t o1;
  line_t o2;
  line_t n;  // evict: the new line of the set
  logic [MaxWays-1:0] pw;  // evict: partition 1's ways before the case
  int unsigned w;
  int unsigned a;
  int unsigned word;
  int unsigned bp;
  bit at_sw;
  longint c_co;  // cycle of the coincident drain
  data_word_t exp_word;  // expected content of the line's array word
  string what;
  what = $sformatf("inj_drain %s", kind.name());
  set_test(what);
  // A dirty line (its write hits set no dirty bit, so no tag write makes them set hazards) and
  // read-hit lines of other sets that keep the data port busy.
  make_resident(1'b1, l, w);
  if (w == NoWay) return;
  dr_other_line(set_of(l), o1);
  dr_other_line(set_of(l), o2);
  a = set_of(l) * Ways + w;
  word = $urandom_range(WordsPerLine - 1);
  bp = $urandom_range(71);
  at_sw = 1'($urandom_range(1));
  n = new_line(set_of(l));
  pw = csr.part_ways[1];
  if (kind == DrEvict) set_part_ways(1, WayOne << w);
  errq.delete();
  wb_log.delete();
  dmon_clear();
  dmon_on = 1'b1;
  inj_cmd(1'b0, 1'b0, BankIdx, at_sw, set_of(l), w, word, bp);
  // Back to back, one request per cycle from an idle bank.
  case (kind)
    DrMerge: begin
      void'(wr(l, part_strb(), '0));
      void'(wr(l, part_strb(), '0));
      void'(wr(l, part_strb(), '0));
    end
    DrAmoLine: begin
      void'(wr(l, part_strb(), '0));
      void'(rd(o1, '0));
      void'(amo_add(l));
    end
    DrAmoWord: begin
      void'(wr(l, part_strb(), '0));
      void'(rd(o1, '0));
      void'(amo_add(l));
      void'(rd(o2, '0));
    end
    DrDrop: begin
      void'(wr(l, part_strb(), '0));
      void'(rd(o1, '0));
      void'(maint(AXL_OP_INVAL, l));
    end
    DrEvict: begin
      void'(wr(l, part_strb(), '0));
      void'(rd(o1, '0));
      void'(rd(n, 3'd1));
    end
    default: begin  // DrInval
      void'(wr(l, part_strb(), '0));
      void'(rd(o1, '0));
      void'(rd(o2, '0));
      void'(maint(AXL_OP_INVAL, l));
    end
  endcase
  wait_quiet();
  dmon_on = 1'b0;
  if (kind == DrEvict) set_part_ways(1, pw);
  expect_no_recs("the sequence");
  // The coincidence in the drain's own cycle.
  case (kind)
    DrMerge: c_co = dmon_wr_cycle(l, 3);
    DrAmoLine: c_co = dmon_wr_cycle(l, 2);
    DrAmoWord: begin
      c_co = dmon_wr_cycle(l, 2);
      if (c_co >= 0) begin
        if (dmon_drained(a, c_co)) c_co = -1;  // that is the S5 case
        else c_co = c_co + 1;
      end
    end
    DrDrop: c_co = (dmon_mnt_c.size() == 1) ? dmon_mnt_c[0] : -1;
    DrEvict: c_co = (dmon_evict_c.size() == 1) ? dmon_evict_c[0] : -1;
    default: c_co = (dmon_mnt_c.size() == 1) ? dmon_mnt_c[0] - 1 : -1;
  endcase
  if (c_co < 0 || !dmon_drained(a, c_co)) begin
    string s;
    int unsigned set;
    set = set_of(l);
    s   = "";
    foreach (dmon_drain_c[i]) s = {s, $sformatf(" %0d@%0d", dmon_drain_a[i], dmon_drain_c[i])};
    fail($sformatf("no drain of {set %0d, way %0d} met its event in its cycle", set, w));
    $display("  event cycle %0d; drains (address@cycle):%s", c_co, s);
    return;
  end
  $display("cycle %0d: %s: drain of {set %0d, way %0d} in cycle %0d met its event", cycle, what,
           set_of(l), w, c_co);
  if (kind == DrDrop || kind == DrInval) begin
    int unsigned wn;
    int unsigned n0;
    // The drained line leaves the cache: the injection stays armed, the array holds the line as
    // it was drained (the write hit merged), and the way is invalid.
    if (n_inj_done != 0) begin
      fail($sformatf("%0d inj_done pulses; the injection must stay armed", n_inj_done));
    end
    exp_word = dr_stored(ref_mem.read(l), 1'b0, word, bp);
    dr_check_stored(set_of(l), w, exp_word, "drained line");
    find_way(l, wn);
    if (wn != NoWay) fail($sformatf("line %h still in way %0d", l, wn));
    // The invalidation dropped the dirty line: memory holds the line as before the writes.
    ref_mem.lines[l] = dram.read(l);
    // The next write of the way that stays is the install of a refill of the line there.
    n0 = n_inj_done;
    rehome(l, w);
    if (n_inj_done != n0 + 1) begin
      fail($sformatf("%0d inj_done pulses at the refill's install, expected 1", n_inj_done - n0));
    end
    expect_no_recs("refill");
    exp_word = dr_stored(ref_mem.read(l), 1'b1, word, bp);
    dr_check_stored(set_of(l), w, exp_word, "installed line");
    dr_read_reports(l, w, word, bp, "read after the install");
  end else if (kind == DrEvict) begin
    int unsigned wn;
    line_t wl[$];
    data_t wd[$];
    // The victim leaves from the entry with the write merged; the drain leaves the injection
    // armed and the install of the new line in the way fires it.
    wl.push_back(l);
    wd.push_back(ref_mem.read(l));
    expect_wbs("victim", wl, wd);
    if (dmon_inj_c.size() != 1) begin
      fail($sformatf("%0d inj_done pulses, expected 1", dmon_inj_c.size()));
    end else if (dmon_inj_c[0] - 1 == c_co) begin
      fail($sformatf("the drain of the dropped entry in cycle %0d fired the injection", c_co));
    end else if (!dmon_filled(dmon_inj_c[0] - 1)) begin
      fail($sformatf("inj_done in cycle %0d follows no FILL", dmon_inj_c[0]));
    end
    find_way(n, wn);
    if (wn != w) fail($sformatf("line %h in way %0d, expected %0d", n, wn, w));
    exp_word = dr_stored(ref_mem.read(n), 1'b1, word, bp);
    dr_check_stored(set_of(n), w, exp_word, "installed line");
    dr_read_reports(n, w, word, bp, "read after the install");
  end else begin
    // The entry stays with the data written in the drain cycle; its next drain fires the
    // injection, with every write merged.
    if (n_inj_done != 1) begin
      fail($sformatf("%0d inj_done pulses, expected 1", n_inj_done));
    end
    if (dmon_inj_c.size() != 1) begin
      fail($sformatf("%0d inj_done pulses seen by the monitor", dmon_inj_c.size()));
    end else if (dmon_inj_c[0] - 1 == c_co) begin
      fail($sformatf("the coincident drain in cycle %0d fired the injection", c_co));
    end else if (!dmon_drained(a, dmon_inj_c[0] - 1)) begin
      fail($sformatf("inj_done in cycle %0d follows no drain of the line's entry", dmon_inj_c[0]));
    end
    exp_word = dr_stored(ref_mem.read(l), 1'b1, word, bp);
    dr_check_stored(set_of(l), w, exp_word, "drained line");
    dr_read_reports(l, w, word, bp, "read after the drain");
  end
  // The injection fired once in the case, so none is left armed for the next one.
  if (n_inj_done != 1) fail($sformatf("%0d inj_done pulses in all", n_inj_done));
endtask

task automatic t_inj_drain();
  t_inj_drain_case(DrMerge);
  t_inj_drain_case(DrAmoLine);
  t_inj_drain_case(DrAmoWord);
  t_inj_drain_case(DrDrop);
  t_inj_drain_case(DrEvict);
  t_inj_drain_case(DrInval);
  errq.delete();
endtask
