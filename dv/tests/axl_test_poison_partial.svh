// poison_partial: a write hit never clears poison, unless it is a full-line write
// (architecture, "Poison and error containment": poison is kept per 64-bit word; only a
// full-line write, one request with all 64 byte strobes, clears it; any other write leaves every
// poisoned word poisoned, a write of all eight bytes of the word and several writes that
// together cover the word or the line included; error-response table: a write to a poisoned
// line answers OKAY and the line stays poisoned).
//
// For a poisoned word in several words of several lines (every bank), made poisoned by a
// register-armed double-bit injection (INJ_CTRL) carried by a whole-line write of a resident
// line, each of these write hits is followed by a whole-line read that must answer SLVERR on the
// beats of the poisoned word only (the scoreboard checks the data of every other beat):
// - a 1-byte, a 2-byte and a 4-byte write into the poisoned word;
// - an 8-byte write of the poisoned word with one strobe low (seven of its eight bytes);
// - two 4-byte writes that together, but neither alone, cover the word;
// - a whole-word write of a neighbouring word;
// - a whole-line write whose strobes leave out one byte of the poisoned word;
// - an 8-byte write of the whole poisoned word (with the write before it, the line is covered
//   by two writes).
// Then a full-line write: the read answers OKAY on every beat, with the data (scoreboard). Every
// write must answer OKAY.
class axl_test_poison_partial extends axl_test_ras_base;

  localparam bit [33:0] Base = 34'h0270_0000;

  function new(axl_env_cfg cfg);
    super.new("poison_partial", cfg);
    // No access trains the prefetcher: the armed injection must land in the line under test,
    // not in a prefetch fill that becomes the bank's next data-array write.
    axuser = user_no_prefetch();
  endfunction

  virtual function void configure();
    cfg.min_reads = 16;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  // Write of one beat at byte `off` of line `l`, `size` bytes, with byte `drop` of the line
  // left out of the strobes (none when drop >= 64).
  task write_beat(int p, bit [33:0] l, bit [5:0] off, bit [2:0] size, int drop, string what);
    axl_axi_txn t;
    t = gen.make(AXL_TXN_WRITE, p, {l, off}, 0, size, axl_pkg::AXL_BURST_INCR, 6'd4);
    t.user = axuser;
    if (drop < 64) t.wstrb[0][drop%cfg.port_bytes()] = 1'b0;
    do_txn(t);
    if (t.bresp != axl_pkg::AXL_RESP_OKAY) begin
      fail($sformatf("%s: write %s answered %0d", what, t.sprint(), t.bresp));
    end
  endtask

  // Whole-line write with byte `drop` of the line left out of the strobes.
  task write_line_drop(int p, bit [33:0] l, int drop, string what);
    axl_axi_txn  t;
    int unsigned pb;
    pb = cfg.port_bytes();
    t = gen.line_write(p, l, 6'd4);
    t.user = axuser;
    t.wstrb[drop/pb][drop%pb] = 1'b0;
    do_txn(t);
    if (t.bresp != axl_pkg::AXL_RESP_OKAY) begin
      fail($sformatf("%s: write %s answered %0d", what, t.sprint(), t.bresp));
    end
  endtask

  task one_word(int p, bit [33:0] l, int unsigned w);
    bit [7:0] pw;
    bit [5:0] wo;
    int unsigned nb;
    pw = 8'(1 << w);
    wo = 6'(8 * w);
    nb = (w + 1) % 8;
    write_bytes(p, l, 0, 64);
    inj_arm(env.ref_mem.map.bank_of(l), w, 17 + 5 * w, 1'b1);
    write_bytes(p, l, 0, 64);
    inj_wait();
    model_poison(l, w);
    read_expect(p, l, pw, $sformatf("word %0d poisoned", w));
    write_beat(p, l, wo + 6'd5, 3'd0, 64, "1-byte write");
    read_expect(p, l, pw, $sformatf("word %0d after a 1-byte write", w));
    write_beat(p, l, wo + 6'd2, 3'd1, 64, "2-byte write");
    read_expect(p, l, pw, $sformatf("word %0d after a 2-byte write", w));
    write_beat(p, l, wo + 6'd4, 3'd2, 64, "4-byte write");
    read_expect(p, l, pw, $sformatf("word %0d after a 4-byte write", w));
    write_beat(p, l, wo, 3'd3, int'(wo) + 3, "8-byte write, one strobe low");
    read_expect(p, l, pw, $sformatf("word %0d after 7 of its 8 bytes written", w));
    write_beat(p, l, wo, 3'd2, 64, "low half");
    write_beat(p, l, wo + 6'd4, 3'd2, 64, "high half");
    read_expect(p, l, pw, $sformatf("word %0d after its two halves in two writes", w));
    write_beat(p, l, 6'(8 * nb), 3'd3, 64, "neighbouring word");
    read_expect(p, l, pw, $sformatf("word %0d after a whole write of word %0d", w, nb));
    write_line_drop(p, l, int'(wo) + 7, "whole line but one byte");
    read_expect(p, l, pw, $sformatf("word %0d after a line write without its byte 7", w));
    write_beat(p, l, wo, 3'd3, 64, "whole word");
    read_expect(p, l, pw, $sformatf("word %0d after a whole write of it", w));
    write_bytes(p, l, 0, 64);
    read_expect(p, l, 8'h00, $sformatf("word %0d after a full-line write", w));
  endtask

  virtual task body();
    bit [33:0] l;
    int p;
    apb_start();
    p = 0;
    for (int k = 0; k < 2 * int'(cfg.num_banks) + 2; k++) begin
      l = Base + 34'(k * 5);
      one_word(p, l, (3 * k + 1) % 8);
      p = (p + 1) % int'(cfg.num_ports);
    end
    note("poisoned words checked");
  endtask

endclass
