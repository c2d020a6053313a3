// Test err_queue of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its module
// scope; it uses the body's state, requests and checks).
// Error record queue (doc/bank.rst, "Errors"): the new records of a cycle (S5 data error, then
// write-back error, then S4 tag error) enter a queue of four per bank; one record leaves per
// cycle into the registered output; a record that finds the queue full is dropped and the next
// record to leave after the drop carries ovf = 1. The output has no ready (doc/bank.rst,
// "Resources": the queue is drained whatever the traffic), so only more than one new record per
// cycle fills it.
// Stimulus, two records per read and no cycle without an issue between the reads: read hits to
// lines of eight sets, back to back; each line has one word stored with the poison mark (an S5
// AXL_ERR_DATA_UNCORR record at every read, and no in-place rewrite, so no merge buffer entry)
// and its set has a double-bit error in the entry of another way (an S4 AXL_ERR_TAG_LOST record
// at every lookup of the set; an uncorrectable entry is not corrected in place, so no tag write
// and no blocked tag read follows). Read i's tag record arrives in the same cycle as read
// i - 1's data record. Write-back acknowledgements of cleans, held and answered SLVERR, are
// released one per cycle into the burst (AXL_ERR_MEM_WRITE records, the third source; their
// MRSP issues take S1 cycles ahead of the reads). Checks: the records seen and the cycles with
// a drop account for every error; at least one drop; the queue drains one record per cycle
// after a drop; every record leaving after a drop carries ovf and no other does; the records
// that leave are a subsequence of the arrival order (read records, and the acknowledgements'
// records in acknowledgement order), with their fields. Then each read alone gives exactly its
// two records, and the planted errors are removed again.
localparam int unsigned QueueLines = 8;
localparam int unsigned RecQueueDepth = 4;

// An expected error record (the fields the test checks).
typedef struct {
  axl_err_kind_e kind;
  axl_err_src_e  src;
  line_t         line;
  int unsigned   way;
  int unsigned   word;
  logic [7:0]    syn;
} eq_exp_t;

// A record seen on err_o and the cycle it was seen.
typedef struct {
  axl_err_rec_t rec;
  longint       t;
} eq_obs_t;

// The bank field is checked for every record by observe(); ovf by the test.
/* verilator lint_off UNUSEDSIGNAL */
function automatic bit eq_match(axl_err_rec_t r, eq_exp_t e);
  if (r.kind != e.kind || r.src != e.src || r.line != e.line || 32'(r.way) != e.way) return 1'b0;
  if (r.syndrome != e.syn) return 1'b0;
  if (e.kind == AXL_ERR_DATA_UNCORR && 32'(r.word) != e.word) return 1'b0;
  return 1'b1;
endfunction

function automatic string eq_str(axl_err_rec_t r);
  return $sformatf(
      "%s src %s line %h way %0d word %0d syndrome %h ovf %0d",
      r.kind.name(),
      r.src.name(),
      r.line,
      r.way,
      r.word,
      r.syndrome,
      r.ovf
  );
endfunction
/* verilator lint_on UNUSEDSIGNAL */

task automatic t_err_queue();
  line_t ls[$];  // lines read in the burst
  int unsigned ws[$];  // their ways
  int unsigned pws[$];  // their words stored with the poison mark
  int unsigned lws[$];  // the way of their set with a double-bit tag error
  int unsigned tb0[$];  // the two inverted bits of that way's entry
  int unsigned tb1[$];
  tag_word_t saved[$];  // that way's stored entry before the error
  int unsigned mark_bits[$];  // stored bits that turn a word's code into the poison mark
  logic [7:0] mark_syn;
  eq_exp_t exp_rd[$];  // records of the reads in arrival order
  line_t ack_lines[$];  // lines of the held acknowledgements in release order
  eq_obs_t obs[$];
  longint drops[$];  // cycles with a drop not yet followed by a record with ovf
  longint t_first_drop;
  int unsigned n_rec;
  int unsigned n_after;
  int unsigned n_ovf;
  int unsigned n_drop;
  int unsigned n_gap;
  int unsigned n_new[4];  // cycles by new records (bank-internal view, printed only)
  int unsigned n_total;
  int unsigned set0;
  line_t ds[$];
  int unsigned nd;
  longint t_rel;
  set_test("err_queue");
  for (int unsigned k = 0; k < DataEccW; k++) if (PoisonEcc[k]) mark_bits.push_back(64 + k);
  mark_syn = data_code.syndrome(mark_bits);
  set0 = $urandom_range(Sets - 1);
  nd = (Cfg.NumWb < QueueLines) ? Cfg.NumWb : QueueLines;
  for (int unsigned i = 0; i < nd; i++) begin
    line_t l;
    l = new_line((set0 + 2 * i + 1) % Sets);
    one(wr(l, part_strb(), '0));
    ds.push_back(l);
  end
  for (int unsigned i = 0; i < QueueLines; i++) begin
    line_t l;
    int unsigned w;
    l = new_line((set0 + 2 * i) % Sets);
    one(rd(l, '0));
    find_way(l, w);
    if (w == NoWay) begin
      fail($sformatf("line %h not resident after its read", l));
      return;
    end
    ls.push_back(l);
    ws.push_back(w);
  end
  // Plant the errors while the bank is idle: the poison mark on one word of each line (its
  // check bits XOR PoisonEcc, doc/bank.rst "Errors") and two inverted bits in the entry of
  // another way of its set.
  for (int unsigned i = 0; i < QueueLines; i++) begin
    int unsigned s;
    int unsigned k;
    int unsigned v;
    int unsigned b [$];
    s = set_of(ls[i]);
    k = $urandom_range(WordsPerLine - 1);
    data_flip(s, ws[i], k, mark_bits);
    poisoned[ls[i]] = WordsPerLine'(1) << k;
    pws.push_back(k);
    v = (ws[i] + 1 + $urandom_range(Ways - 2)) % Ways;
    tag_read(s);
    saved.push_back(tag_acc_rd[v]);
    pick_bits(2, TagRamW, b);
    tb0.push_back(b[0]);
    tb1.push_back(b[1]);
    tag_flip(s, v, b);
    lws.push_back(v);
    exp_rd.push_back('{kind: AXL_ERR_TAG_LOST, src: AXL_ESRC_ACCESS, line: line_t'(s), way: v,
                     word: 0, syn: tag_code.syndrome(b)});
    exp_rd.push_back('{kind: AXL_ERR_DATA_UNCORR, src: AXL_ESRC_ACCESS, line: ls[i], way: ws[i],
                     word: k, syn: mark_syn});
  end
  // Cleans of the dirty lines: their write-backs are pushed, acknowledgements held.
  @(negedge clk);
  ack_hold   = 1'b1;
  ack_resp   = AXL_RESP_SLVERR;
  clean_resp = AXL_RESP_SLVERR;
  foreach (ds[i]) void'(maint(AXL_OP_CLEAN, ds[i]));
  while (send_q.size() > 0 || holding || wb_out < nd) @(posedge clk);
  ack_resp = AXL_RESP_OKAY;
  cycles(8);
  foreach (ack_q[i]) ack_lines.push_back(ack_q[i].line);
  if (unsigned'(ack_lines.size()) != nd) begin
    fail($sformatf("%0d write-back acknowledgements held, expected %0d", ack_lines.size(), nd));
  end
  errq.delete();
  @(negedge clk);
  for (int unsigned i = 0; i < QueueLines; i++) void'(rd(ls[i], '0));
  // The acknowledgements are released about when the first reads reach S4, so that their
  // records meet the read records.
  t_rel = cycle + 4;
  n_drop = 0;
  t_first_drop = -1;
  n_gap = 0;
  foreach (n_new[k]) n_new[k] = 0;
  while (pend.num() > 0 || holding || send_q.size() > 0 || idle !== 1'b1 || err_valid) begin
    @(negedge clk);
    if (ack_hold && cycle >= t_rel) ack_hold = 1'b0;
    #3;
    n_new[$countones(u_dut.u_evt.err_new)]++;
    if (u_dut.obs_err_drop === 1'b1) begin
      n_drop++;
      drops.push_back(cycle);
      if (t_first_drop < 0) t_first_drop = cycle;
    end
    // A full queue drains one record per cycle: a record leaves in each of the cycles after
    // the first drop while the queue's four records go out.
    if (t_first_drop >= 0 && cycle > t_first_drop &&
        cycle <= t_first_drop + longint'(RecQueueDepth) && err_valid !== 1'b1) begin
      n_gap++;
    end
    if (err_valid) begin
      obs.push_back('{rec: err, t: cycle});
      // err_o is registered: the record seen in cycle t left the queue in t - 1, so a drop in
      // cycle d is followed by ovf on the record seen from d + 2 on (the record seen in d + 1
      // left in the cycle of the drop, and may carry it too).
      if (drops.size() > 0 && drops[0] <= cycle - 2) begin
        if (!err.ovf) begin
          fail($sformatf(
               "record %s seen in cycle %0d without ovf after a drop in cycle %0d",
               eq_str(
                   err
               ),
               cycle,
               drops[0]
               ));
        end
        while (drops.size() > 0 && drops[0] <= cycle - 2) void'(drops.pop_front());
      end else if (err.ovf) begin
        if (drops.size() > 0 && drops[0] == cycle - 1) void'(drops.pop_front());
        else fail($sformatf("record %s with ovf = 1 and no drop before it", eq_str(err)));
      end
    end
  end
  wait_quiet();
  clean_resp = AXL_RESP_OKAY;
  n_rec = unsigned'(obs.size());
  n_after = 0;
  n_ovf = 0;
  foreach (obs[j]) begin
    if (obs[j].rec.ovf) n_ovf++;
    if (t_first_drop >= 0 && obs[j].t > t_first_drop) n_after++;
  end
  n_total = 2 * QueueLines + nd;
  $display("err_queue: %0d errors: %0d records, %0d cycles with a drop, %0d with ovf, %0d after %s",
           n_total, n_rec, n_drop, n_ovf, n_after, "the first drop");
  $display("err_queue: cycles with 1, 2 and 3 new records: %0d, %0d, %0d", n_new[1], n_new[2],
           n_new[3]);
  // obs_err_drop is one bit: a cycle may drop up to one record of each of the three sources.
  if (n_rec + n_drop > n_total || n_rec + 3 * n_drop < n_total) begin
    fail($sformatf("%0d records and %0d cycles with a drop for %0d errors", n_rec, n_drop, n_total
         ));
  end
  if (n_drop == 0) begin
    fail("two and three records per cycle did not overflow the queue of four");
  end else begin
    if (n_after < RecQueueDepth) begin
      fail($sformatf(
           "%0d records left after the first drop; the queue holds %0d", n_after, RecQueueDepth));
    end
    if (n_gap != 0) begin
      fail($sformatf(
           "%0d of the %0d cycles after the first drop without a record", n_gap, RecQueueDepth));
    end
    if (n_ovf == 0) fail("no record with ovf = 1 after a drop");
  end
  if (drops.size() > 0) begin
    fail($sformatf("a drop in cycle %0d not followed by a record with ovf", drops[0]));
  end
  // Order: the records that left are those of the arrival order less the dropped ones.
  begin
    int unsigned ri;
    int unsigned ai;
    ri = 0;
    ai = 0;
    foreach (obs[j]) begin
      axl_err_rec_t r;
      r = obs[j].rec;
      if (r.kind == AXL_ERR_MEM_WRITE) begin
        if (r.src != AXL_ESRC_MEM || r.syndrome != 8'(AXL_RESP_SLVERR)) begin
          fail($sformatf(
               "write-back error record %s, expected source MEM, syndrome %h",
               eq_str(
                   r
               ),
               8'(AXL_RESP_SLVERR)
               ));
        end
        while (ai < unsigned'(ack_lines.size()) && ack_lines[ai] != r.line) ai++;
        if (ai == unsigned'(ack_lines.size())) begin
          fail($sformatf("write-back error record %s out of acknowledgement order", eq_str(r)));
        end else begin
          ai++;
        end
      end else begin
        bit known;
        known = 1'b0;
        foreach (exp_rd[e]) if (eq_match(r, exp_rd[e])) known = 1'b1;
        if (!known) begin
          fail($sformatf("unexpected record %s in cycle %0d", eq_str(r), obs[j].t));
        end else begin
          while (ri < unsigned'(exp_rd.size()) && !eq_match(r, exp_rd[ri])) ri++;
          if (ri == unsigned'(exp_rd.size())) begin
            fail($sformatf("record %s in cycle %0d out of arrival order", eq_str(r), obs[j].t));
          end else begin
            ri++;
          end
        end
      end
    end
  end
  // Each read alone: exactly its tag record and its data record.
  errq.delete();
  foreach (ls[i]) begin
    one(rd(ls[i], '0));
    expect_recs("read alone, tag", AXL_ERR_TAG_LOST, ls[i], lws[i], 1'b1, exp_rd[2*i].syn, 1, 1);
    expect_recs("read alone, data", AXL_ERR_DATA_UNCORR, ls[i], ws[i], 1'b1, mark_syn, 1, 1);
    expect_no_recs("read alone");
  end
  // Remove the planted errors (the bank wrote neither word): the entry is restored, the word
  // takes its own code again.
  foreach (ls[i]) begin
    int unsigned b [$];
    int unsigned s;
    s = set_of(ls[i]);
    b.delete();
    b.push_back(tb0[i]);
    b.push_back(tb1[i]);
    tag_flip(s, lws[i], b);
    if (tag_acc_rd[lws[i]] !== saved[i]) begin
      fail($sformatf("entry of way %0d of set %0d changed under its double-bit error", lws[i], s));
    end
    data_flip(s, ws[i], pws[i], mark_bits);
    poisoned.delete(ls[i]);
  end
  foreach (ls[i]) one(rd(ls[i], '0));
  expect_no_recs("reads after the errors were removed");
endtask
