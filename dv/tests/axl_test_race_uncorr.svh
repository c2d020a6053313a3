// race_uncorr: an uncorrectable error found on a dirty victim during eviction (a race of the
// specification), at the top level, by construction, following the architecture's "Poison and
// error containment": a dirty line with poisoned words is written back with wb.poison set for
// those words (WUSER on the manager port) and, refilled, keeps them poisoned; a read answers
// SLVERR on the beats that overlap a poisoned word. For each of NumLines lines in fresh sets:
// the line is written (dirty, alone in its set), two bits of its 64-bit word 0 are flipped in
// the data array (the testbench's storage error injector, in every way of the set: the other
// ways hold no line), the set is filled with other lines until the dirty line is evicted
// (batches of NumWays + 1 reads, at most four, until its WB_UNCORR record is read),
// and the line is read back: every beat that covers bytes 0 to 7 must answer SLVERR, every
// other beat OKAY with the written data. The race monitor counts the error record of kind
// WB_UNCORR (cg_race wb_uncorr). The bank document ("Errors", "Eviction") says that the
// eviction raises AXL_ERR_WB_UNCORR for the line, so a missing record of that kind and line
// fails the test, and so does a record of another kind for the line before it.
// The storage injector is used, not the register injection (INJ_CTRL), so that the flip lands
// in the stored line after its write and before its eviction.
// The lines go in groups of Lanes, each line in its own set, every step (write, injection,
// batch, read-back) for the whole group at once; the error record queue is read after every
// batch and every read-back. A step raises at most one record per line of the group, and the
// queue holds four (registers document, "Error record queue"), so no record is lost. Line i
// goes to bank i modulo NumBanks and set 3 + 11 i modulo the set count: a pass of as many
// lines as a bank has sets uses each (bank, set) at most once. Where NumLines needs more than
// one pass (64 sets on the Controller and the smoke point), each further pass starts with a
// whole-cache clean-and-invalidate, so that its sets are empty again, and takes new lines.
// NumLines gives the race 100 hits per configuration from this run alone.
class axl_test_race_uncorr extends axl_test_ras_base;

  localparam int NumLines = 100;
  localparam bit [2:0] KindWbUncorr = 3'(axl_pkg::AXL_ERR_WB_UNCORR);
  localparam int MaxBatches = 4;
  // Lines handled at once: the error record queue's depth (four on every configuration); a
  // power of two, so that a group never straddles two passes.
  localparam int Lanes = 4;

  int n_unread;  // records released unread

  function new(axl_env_cfg cfg);
    super.new("race_uncorr", cfg);
    n_unread = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = NumLines * int'(cfg.num_ways);
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  // Reads and releases every record of the error queue. With `keep`, the kind and the line of
  // each go to `recs` (the fields this test checks); without, they are released unread.
  /* verilator lint_off UNUSEDSIGNAL */
  task drain(bit keep);
    bit [31:0] st;
    bit [31:0] lo;
    bit [31:0] hi;
    err_rec_t r;
    for (int k = 0; k < 16; k++) begin
      reg_rd(RegErrStatus, st);
      if (!st[0]) return;
      if (keep) begin
        reg_rd(RegErrAddrLo, lo);
        reg_rd(RegErrAddrHi, hi);
        r = '{default: 0};
        r.kind = st[6:4];
        r.line = {hi[7:0], lo[31:6]};
        recs.push_back(r);
        note($sformatf("error record: kind %0d line %h", r.kind, r.line));
      end else begin
        n_unread++;
      end
      reg_wr(RegErrStatus, 32'h1);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  virtual task body();
    bit [33:0] q[Lanes][$];
    bit [33:0] l[Lanes];
    int bank[Lanes];
    int set[Lanes];
    bit evicted[Lanes];
    axl_axi_txn t[$];
    axl_axi_txn r[Lanes];
    axl_axi_txn rd;
    bit all_evicted;
    int n_batches;
    int nb;
    int idx;
    int bpw;
    int np;
    int sets;
    int pass;
    int i;
    n_batches = 0;
    nb = int'(cfg.num_ways) + 1;
    np = int'(cfg.num_ports);
    apb_start();
    drain(1'b0);
    recs.delete();
    bpw  = int'(cfg.port_bytes());
    sets = int'(env.ref_mem.map.sets);
    for (int g = 0; g < NumLines; g += Lanes) begin
      pass = g / sets;
      if (g > 0 && g % sets == 0) begin
        // Every line of the cache is clean here (each dirty line was evicted, its refill only
        // read), so the command has nothing to write back; it empties the sets of the pass.
        mnt_begin();
        mnt_go(MntCleanInval, ScopeAll);
        mnt_wait();
        drain(1'b0);
      end
      t.delete();
      for (int j = 0; j < Lanes; j++) begin
        i = g + j;
        bank[j] = i % int'(cfg.num_banks);
        // A set below the bank's set count (Controller and the smoke point have 64 sets).
        set[j] = (3 + 11 * i) % sets;
        lines_of_set(34'h0380_0000 + 34'(pass) * 34'h0010_0000, bank[j], set[j],
                     MaxBatches * nb + 1, q[j]);
        l[j] = q[j][0];
        t.push_back(gen.line_write(j % np, l[j], 6'(1 + j)));
        t[j].user = user_no_prefetch();
        submit(t[j]);
      end
      wait_all(t);
      ctrl.wait_cycles(64);
      for (int j = 0; j < Lanes; j++) begin
        for (int w = 0; w < int'(cfg.num_ways); w++) ctrl.inject_data(bank[j], set[j], w, 0, 5, 40);
        evicted[j] = 1'b0;
      end
      // Batches of NumWays + 1 reads of new lines of the set until the eviction of the line
      // reports its record: the tree pseudo-LRU is not a true LRU, so the line, written first,
      // is not always the victim of the first batch (fills install in the order the DRAM
      // answers).
      all_evicted = 1'b0;
      for (int bt = 0; bt < MaxBatches && !all_evicted; bt++) begin
        for (int j = 0; j < Lanes; j++) begin
          if (evicted[j]) continue;
          for (int k = 0; k < nb; k++) begin
            idx = 1 + bt * nb + k;
            rd = gen.line_read(j % np, q[j][idx], 6'(8 + 8 * j + k % 8));
            rd.user = user_no_prefetch();
            submit(rd);
          end
          n_batches++;
        end
        env.wait_quiet();
        drain(1'b1);
        all_evicted = 1'b1;
        for (int j = 0; j < Lanes; j++) begin
          foreach (recs[m]) begin
            if (recs[m].line == l[j] && recs[m].kind != KindWbUncorr && !evicted[j]) begin
              fail($sformatf(
                   "line %h: error record of kind %0d before its eviction", l[j], recs[m].kind));
            end
          end
          evicted[j] = have_rec(KindWbUncorr, l[j], -1);
          all_evicted &= evicted[j];
        end
      end
      for (int j = 0; j < Lanes; j++) begin
        if (!evicted[j]) begin
          fail($sformatf(
               "line %h: no error record of kind WB_UNCORR after %0d reads of its set",
               l[j],
               MaxBatches * nb
               ));
        end
      end
      recs.delete();
      // Word 0 (bytes 0 to 7) is poisoned from here on (per-word poison): the model expects
      // SLVERR on the beats that cover it and OKAY with the written data on the others.
      t.delete();
      for (int j = 0; j < Lanes; j++) begin
        env.ref_mem.poison_word({l[j], 6'd0}, ctrl.cycle);
        r[j] = gen.line_read((1 + j) % np, l[j], 6'(40 + j));
        t.push_back(r[j]);
        submit(r[j]);
      end
      wait_all(t);
      for (int j = 0; j < Lanes; j++) begin
        foreach (r[j].rresp[b]) begin
          if ((b * bpw < 8) != (r[j].rresp[b] == axl_pkg::AXL_RESP_SLVERR)) begin
            fail($sformatf(
                 "line %h beat %0d answered %0d: SLVERR expected only on word 0",
                 l[j],
                 b,
                 r[j].rresp[b]
                 ));
          end
        end
      end
      // The reads of the poisoned refills report their own records (a record leaves its bank
      // a few cycles after the response); they are released unread, before the next group.
      ctrl.wait_cycles(64);
      drain(1'b0);
    end
    note($sformatf(
         "%0d lines evicted with %0d batches of reads; %0d records released unread",
         NumLines,
         n_batches,
         n_unread
         ));
  endtask

endclass
