// poison_evict: poison moves with a dirty victim to memory and back (architecture, "Poison and
// error containment": a dirty line with poisoned words is written back with WUSER poison set
// for those words, a refill takes RUSER into the line; requirement: "an uncorrectable error
// found on a dirty victim during eviction").
//
// 1. A dirty line gets a register-armed double-bit injection into word 2 (carried by a
//    whole-line write) and is never read in the cache; lines of its set are then read until it
//    is evicted. The eviction finds the uncorrectable word: the error queue must hold a record
//    of kind AXL_ERR_WB_UNCORR (4) for the line and word 2, IRQ_STATUS.ERR_UNCORR must be set
//    and irq_err_o high (IRQ_ENABLE set), and the DRAM image must hold word 2 poisoned and no
//    other word of the line. A read (refill) answers SLVERR on word 2's beats and the written
//    data elsewhere.
// 2. A line whose word 1 the DRAM model holds poisoned (preloaded): a read answers SLVERR on
//    word 1's beats; an 8-byte write hit of word 1 leaves it poisoned (only a full-line write
//    clears poison: architecture, "Poison and error containment"), so the read still answers
//    SLVERR there; once evicted, the DRAM image holds word 1 poisoned and no other word of the
//    line, and the refill answers SLVERR on word 1's beats with the written data elsewhere.
//    Then a full-line write hit clears it: the read answers OKAY; once evicted, the DRAM image
//    holds the full-line write's data (the write-back took place) with no word of the line
//    poisoned, and the refill answers OKAY with the written data.
// Each eviction is made by evict, which reads lines of the set under one-way partition masks,
// one way after the other, and fails the test unless the line's write-back appears on a
// manager port. With every way allowed, misses of one set sent at once choose their victims
// among the ways no MSHR holds before any of them installs, and a line the tree holds recent
// can stay (seen on Gateway: 32 such misses left the line of 16 ways resident, so the check
// read the poison of its earlier write-back).
class axl_test_poison_evict extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h02d0_0000;

  function new(axl_env_cfg cfg);
    super.new("poison_evict", cfg);
    // No access trains the prefetcher: the armed injection must land in the line under test,
    // not in a prefetch fill that becomes the bank's next data-array write.
    axuser = user_no_prefetch();
  endfunction

  virtual function void configure();
    cfg.min_reads = 8;
    cfg.watchdog_cycles = 600_000;
  endfunction

  // The DRAM image of line `l` holds exactly the words of `exp` poisoned.
  function void check_image(bit [33:0] l, bit [7:0] exp, string what);
    for (int unsigned w = 0; w < 8; w++) begin
      if (axl_dram_model::is_poisoned({l, 6'(8 * w)}) != exp[w]) begin
        fail($sformatf(
             "DRAM image, %s: word %0d of line %h poisoned %0d, expected %0d",
             what,
             w,
             l,
             axl_dram_model::is_poisoned(
                 {l, 6'(8 * w)}
             ),
             exp[w]
             ));
      end
    end
  endfunction

  virtual task body();
    bit [33:0] l;
    bit [33:0] m;
    bit [31:0] st;
    apb_start();
    reg_wr(RegIrqStatus, 32'hFF);
    reg_wr(RegIrqEnable, 32'h3);
    err_drain();
    recs.delete();
    // 1. Dirty poisoned victim.
    l = Base;
    write_bytes(0, l, 0, 64);
    inj_arm(env.ref_mem.map.bank_of(l), 2, 33, 1'b1);
    write_bytes(0, l, 0, 64);
    inj_wait();
    model_poison(l, 2);
    evict(0, l);
    ctrl.wait_cycles(200);
    check_image(l, 8'h04, "evicted dirty poisoned victim");
    reg_rd(RegIrqStatus, st);
    if (!st[IrqErrUncorr])
      fail($sformatf("IRQ_STATUS %h: ERR_UNCORR not set after the eviction", st));
    if (ctrl.irq_err !== 1'b1) fail("irq_err_o low with ERR_UNCORR pending and enabled");
    err_drain();
    if (!have_rec(3'(axl_pkg::AXL_ERR_WB_UNCORR), l, 2)) begin
      fail($sformatf(
           "no record of kind %0d for line %h word 2 in the error queue",
           axl_pkg::AXL_ERR_WB_UNCORR,
           l
           ));
    end
    read_expect(0, l, 8'h04, "refill of the poisoned victim");
    // 2. Poison preloaded in memory.
    m = Base + 34'd64;
    axl_dram_model::set_poison({m, 6'd8}, 1'b1);
    model_poison(m, 1);
    read_expect(0, m, 8'h02, "refill of a line poisoned in memory");
    write_bytes(0, m, 8, 8);
    read_expect(0, m, 8'h02, "after a whole write of the poisoned word");
    evict(0, m);
    ctrl.wait_cycles(200);
    check_image(m, 8'h02, "written back after a whole write of word 1");
    read_expect(0, m, 8'h02, "refill after the write-back of the poisoned word");
    write_bytes(0, m, 0, 64);
    read_expect(0, m, 8'h00, "after a full-line write");
    evict(0, m);
    ctrl.wait_cycles(200);
    if (check_dram_lines(
            m, m, "DRAM data after the eviction that follows the full-line write"
        ) != 0)
      fail($sformatf("line %h was not written back after the full-line write", m));
    check_image(m, 8'h00, "written back after a full-line write");
    read_expect(0, m, 8'h00, "refill after the write-back of the full-line write");
  endtask

endclass
