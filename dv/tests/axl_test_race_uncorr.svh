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
// WB_UNCORR (cg_race wb_uncorr). The error record queue is read after every line (so that it
// never overflows): the bank document ("Errors", "Eviction") says that the eviction raises
// AXL_ERR_WB_UNCORR for the line, so a missing record of that kind and line fails the test.
// The storage injector is used, not the register injection (INJ_CTRL), so that the flip lands
// in the stored line after its write and before its eviction.
class axl_test_race_uncorr extends axl_test_ras_base;

  localparam int NumLines = 40;
  localparam bit [2:0] KindWbUncorr = 3'(axl_pkg::AXL_ERR_WB_UNCORR);
  localparam int MaxBatches = 4;

  function new(axl_env_cfg cfg);
    super.new("race_uncorr", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = NumLines * int'(cfg.num_ways);
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  virtual task body();
    bit [33:0] q[$];
    bit [33:0] l;
    axl_axi_txn t;
    axl_axi_txn r;
    int bank;
    int set;
    int bpw;
    bit evicted;
    int n_batches;
    int nb;
    int idx;
    n_batches = 0;
    nb = int'(cfg.num_ways) + 1;
    apb_start();
    err_drain();
    recs.delete();
    bpw = int'(cfg.port_bytes());
    for (int i = 0; i < NumLines; i++) begin
      bank = i % int'(cfg.num_banks);
      // A set below the bank's set count (Controller and the smoke point have 64 sets).
      set  = (3 + 11 * i) % int'(env.ref_mem.map.sets);
      lines_of_set(34'h0380_0000, bank, set, MaxBatches * (int'(cfg.num_ways) + 1) + 1, q);
      l = q[0];
      t = gen.line_write(0, l, 6'd1);
      t.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
      do_txn(t);
      ctrl.wait_cycles(64);
      for (int w = 0; w < int'(cfg.num_ways); w++) ctrl.inject_data(bank, set, w, 0, 5, 40);
      // Batches of NumWays + 1 reads of new lines of the set until the eviction of l reports
      // its record: the tree pseudo-LRU is not a true LRU, so l, written first, is not always
      // the victim of the first batch (fills install in the order the DRAM answers).
      evicted = 1'b0;
      for (int bt = 0; bt < MaxBatches && !evicted; bt++) begin
        for (int k = 0; k < nb; k++) begin
          idx = 1 + bt * nb + k;
          r = gen.line_read(0, q[idx], 6'(2 + k % 8));
          r.user = {2'(axl_pkg::AXL_PF_NONE), 3'd0};
          submit(r);
        end
        env.wait_quiet();
        err_drain();
        foreach (recs[j]) begin
          if (recs[j].line == l && recs[j].kind != KindWbUncorr) begin
            fail($sformatf("line %h: error record of kind %0d before its eviction", l, recs[j].kind
                 ));
          end
        end
        evicted = have_rec(KindWbUncorr, l, -1);
        n_batches++;
      end
      if (!evicted) begin
        fail($sformatf(
             "line %h: no error record of kind WB_UNCORR after %0d reads of its set",
             l,
             MaxBatches * (int'(cfg.num_ways) + 1)
             ));
      end
      recs.delete();
      // Word 0 (bytes 0 to 7) is poisoned from here on (per-word poison): the model expects
      // SLVERR on the beats that cover it and OKAY with the written data on the others.
      env.ref_mem.poison_word({l, 6'd0}, ctrl.cycle);
      r = gen.line_read(1 % int'(cfg.num_ports), l, 6'd12);
      do_txn(r);
      foreach (r.rresp[b]) begin
        if ((b * bpw < 8) != (r.rresp[b] == axl_pkg::AXL_RESP_SLVERR)) begin
          fail($sformatf(
               "line %h beat %0d answered %0d: SLVERR expected only on word 0", l, b, r.rresp[b]));
        end
      end
      // The read of the poisoned refill reports its own records; they are dropped here.
      err_drain();
      recs.delete();
    end
    note($sformatf("%0d lines evicted with %0d batches of reads", NumLines, n_batches));
  endtask

endclass
