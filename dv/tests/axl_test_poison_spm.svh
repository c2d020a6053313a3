// poison_spm: an uncorrectable error in a scratchpad line stays contained through partial
// writes (architecture, "Poison and error containment": poison is kept per 64-bit word; a write
// other than a full-line write leaves a poisoned word poisoned, a write of all eight bytes of
// the word included; a full-line write, one request with all 64 byte strobes, replaces the line;
// in the scratchpad a line is never invalidated, so only that write clears it).
//
// One way becomes the scratchpad (slot 0). A whole-line write of a scratchpad line carries a
// register-armed double-bit injection into word 5 (INJ_CTRL: DBL, WORD 5, next data-array write
// of the line's bank). Then: a read answers SLVERR on the beats of word 5 only; partial writes
// of words 2 (4 bytes) and 0 (2 bytes); the read still answers SLVERR on word 5's beats and the
// written bytes elsewhere (scoreboard); a partial write of word 5 itself keeps it poisoned; an
// 8-byte write of word 5 keeps it poisoned too; a full-line write clears it and the read answers
// OKAY everywhere with that data. The error queue must hold an uncorrectable data record (kind
// 3) of the line and word 5. Single 8-byte reads of word 5 (SLVERR while poisoned, OKAY after
// the full-line write) and of its neighbour word 6 (OKAY: poison does not spread to another
// word) check the same per word.
class axl_test_poison_spm extends axl_test_ras_base;

  localparam bit [39:0] SpmBase = 40'h60_0000_0000;

  function new(axl_env_cfg cfg);
    super.new("poison_spm", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 6;
    cfg.watchdog_cycles = 400_000;
  endfunction

  virtual task body();
    bit [33:0] l;
    apb_start();
    spm_setup(1, SpmBase);
    l = spm_line(0, cfg.num_banks - 1, 3);
    write_bytes(0, l, 0, 64);
    inj_arm(env.ref_mem.map.bank_of(l), 5, 10, 1'b1);
    write_bytes(0, l, 0, 64);
    inj_wait();
    model_poison(l, 5);
    read_expect(0, l, 8'h20, "after the injection");
    read_word(0, l, 5, 1'b1, "after the injection");
    read_word(0, l, 6, 1'b0, "after the injection");
    write_bytes(0, l, 16, 4);
    write_bytes(0, l, 0, 2);
    read_expect(0, l, 8'h20, "after partial writes of words 2 and 0");
    write_bytes(0, l, 40, 4);
    read_expect(0, l, 8'h20, "after a partial write of word 5");
    read_word(0, l, 5, 1'b1, "after a partial write of word 5");
    write_bytes(0, l, 40, 8);
    read_expect(0, l, 8'h20, "after a whole write of word 5");
    read_word(0, l, 5, 1'b1, "after a whole write of word 5");
    read_word(0, l, 6, 1'b0, "after a whole write of word 5");
    write_bytes(0, l, 0, 64);
    read_expect(0, l, 8'h00, "after a full-line write");
    read_word(0, l, 5, 1'b0, "after a full-line write");
    err_drain();
    if (!have_rec(3'(axl_pkg::AXL_ERR_DATA_UNCORR), l, 5)) begin
      fail($sformatf("no uncorrectable data record for line %h word 5 in the error queue", l));
    end
  endtask

endclass
