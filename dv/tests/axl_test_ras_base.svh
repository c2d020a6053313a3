// Base of the error-containment tests: error injection, the error record queue and the
// interrupt status through the register map (registers document, "Error injection", "Error
// record queue" and the software sequences of both), a scratchpad set-up, and the reference
// model's poison (axl_ref_mem, "Poison"). Expected values come from the model; the register
// fields are the register map's.
class axl_test_ras_base extends axl_test_feat_base;

  localparam bit [11:0] RegErrStatus = 12'h0C0;
  localparam bit [11:0] RegErrAddrLo = 12'h0C4;
  localparam bit [11:0] RegErrAddrHi = 12'h0C8;
  localparam bit [11:0] RegErrMisc = 12'h0CC;
  localparam bit [11:0] RegInjCtrl = 12'h140;
  localparam bit [11:0] RegInjSetway = 12'h144;
  localparam bit [11:0] RegInjStatus = 12'h148;
  // IRQ_STATUS / IRQ_ENABLE bits
  localparam int unsigned IrqErrUncorr = 1;
  // INJ_STATUS bits
  localparam int unsigned InjPending = 0;
  localparam int unsigned InjDone = 1;
  // Lines read by evict: from line 0x0F00_0000 (byte 0x3_C000_0000), a region no test uses
  // otherwise, so that they miss; at most EvictTries reads per way; cycles allowed after the
  // reads for the evicted line's write-back to appear on a manager port.
  localparam bit [33:0] EvictBase = 34'h0F00_0000;
  localparam int EvictTries = 4;
  localparam longint EvictWbWait = 50_000;

  typedef struct {
    bit [2:0]  kind;      // axl_pkg::axl_err_kind_e
    bit [2:0]  src;       // axl_pkg::axl_err_src_e
    bit [33:0] line;
    bit [2:0]  word;
    bit [3:0]  way;
    bit [7:0]  syndrome;
    bit [1:0]  bank;
    bit        ue;
    bit        of;
  } err_rec_t;

  err_rec_t recs[$];  // records read from the queue
  // AxUSER of every access made by write_bytes, read_expect and read_word: {prefetch hint,
  // partition ID} (architecture, "AxUSER"); evict reads in its partition, with the hint
  // AXL_PF_NONE. A test whose injection is armed for the
  // bank's next data-array write uses the hint AXL_PF_NONE, so that no prefetch fill can take
  // the injection instead of the line under test.
  bit [4:0] axuser;
  // evict: lines read so far from EvictBase (one per set_stride() block, so that every call
  // reads lines no earlier call read), the current call, and what its samplers saw.
  int unsigned evict_lines;
  int unsigned evict_call;
  bit evict_watch;
  bit evict_rd_seen[bit [33:0]];
  bit evict_wr_seen[bit [33:0]];

  function new(string test_name, axl_env_cfg env_cfg);
    super.new(test_name, env_cfg);
    axuser = 5'd0;
    evict_lines = 0;
    evict_call = 0;
    evict_watch = 1'b0;
  endfunction

  // AxUSER with the hint AXL_PF_NONE, partition 0.
  function bit [4:0] user_no_prefetch();
    return {2'(axl_pkg::AXL_PF_NONE), 3'd0};
  endfunction

  // Arms one injection in `bank`: data word `word` (or, with `tag`, the tag entry), codeword bit
  // `bitpos` (and bitpos + 1 with `dbl`), on the bank's next write of that array, or on the
  // next write of (set, way).
  task inj_arm(int unsigned bank, int unsigned word, int unsigned bitpos, bit dbl,
               bit at_setway = 1'b0, int unsigned set = 0, int unsigned way = 0, bit tag = 1'b0);
    poll_bit(RegInjStatus, InjPending, 1'b0, "INJ_STATUS.PENDING");
    if (at_setway) reg_wr(RegInjSetway, (32'(set) << 8) | 32'(way));
    reg_wr(RegInjCtrl,
           (32'd1 << 31) | (32'(bitpos) << 16) | (32'(word) << 8) | (32'(bank) << 4) |
                           (32'(at_setway) << 2) | (32'(dbl) << 1) | 32'(tag));
  endtask

  // Waits until the armed injection was performed and clears DONE.
  task inj_wait();
    poll_bit(RegInjStatus, InjDone, 1'b1, "INJ_STATUS.DONE");
    reg_wr(RegInjStatus, 32'h2);
  endtask

  // Reads and releases every record of the error queue into `recs` (register words, of which
  // the record's fields are used).
  /* verilator lint_off UNUSEDSIGNAL */
  task err_drain();
    bit [31:0] st;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] misc;
    err_rec_t r;
    for (int k = 0; k < 16; k++) begin
      reg_rd(RegErrStatus, st);
      if (!st[0]) return;
      reg_rd(RegErrAddrLo, lo);
      reg_rd(RegErrAddrHi, hi);
      reg_rd(RegErrMisc, misc);
      r.ue = st[2];
      r.of = st[1];
      r.kind = st[6:4];
      r.src = st[10:8];
      r.line = {hi[7:0], lo[31:6]};
      r.word = misc[10:8];
      r.way = misc[15:12];
      r.syndrome = misc[7:0];
      r.bank = misc[17:16];
      recs.push_back(r);
      note($sformatf(
           "error record: kind %0d src %0d line %h word %0d way %0d bank %0d ue %0d",
           r.kind,
           r.src,
           r.line,
           r.word,
           r.way,
           r.bank,
           r.ue
           ));
      reg_wr(RegErrStatus, 32'h1);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Whether a record of `kind` for line `l` (and word `w`, unless w < 0) was read.
  function bit have_rec(bit [2:0] kind, bit [33:0] l, int w);
    foreach (recs[i]) begin
      if (recs[i].kind == kind && recs[i].line == l && (w < 0 || int'(recs[i].word) == w)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Waits for the records of the accesses just completed (a record leaves its bank a few
  // cycles after the response), then reads and releases every record of the queue and checks
  // them: between `min_n` and `max_n` records of `kind`, of a source in the mask `src_ok`
  // (bit k: source k), of bank `bank`, of line `l` (a tag record may carry the set index `set`
  // instead: registers document, "Error record queue"), of word `w` (unless w < 0) and of way
  // `way` (unless way < 0), with UE set for every kind but 0 and 2; any other record fails.
  task expect_recs(string what, bit [2:0] kind, bit [7:0] src_ok, int unsigned bank, bit [33:0] l,
                   int unsigned set, int w, int way, int min_n, int max_n);
    ctrl.wait_cycles(64);
    recs.delete();
    err_drain();
    check_recs(what, kind, src_ok, bank, l, set, w, way, min_n, max_n);
  endtask

  // The check of expect_recs on the records already read into `recs`.
  function void check_recs(string what, bit [2:0] kind, bit [7:0] src_ok, int unsigned bank,
                           bit [33:0] l, int unsigned set, int w, int way, int min_n, int max_n);
    int n;
    bit tag_kind;
    bit line_ok;
    tag_kind = kind == 3'(axl_pkg::AXL_ERR_TAG_CORR) || kind == 3'(axl_pkg::AXL_ERR_TAG_UNCORR) ||
        kind == 3'(axl_pkg::AXL_ERR_TAG_LOST);
    n = 0;
    foreach (recs[i]) begin
      line_ok = recs[i].line == l || (tag_kind && recs[i].line == 34'(set));
      if (recs[i].kind == kind && src_ok[recs[i].src] && int'(recs[i].bank) == int'(bank) &&
          line_ok && (w < 0 || int'(recs[i].word) == w) && (way < 0 || int'(recs[i].way) == way) &&
          recs[i].ue == !(kind == 3'd0 || kind == 3'd2)) begin
        n++;
      end else begin
        fail($sformatf(
             {
               "%s: unexpected error record kind %0d src %0d line %h word %0d way %0d bank %0d",
               " ue %0d"
             },
             what,
             recs[i].kind,
             recs[i].src,
             recs[i].line,
             recs[i].word,
             recs[i].way,
             recs[i].bank,
             recs[i].ue
             ));
      end
    end
    if (n < min_n || n > max_n) begin
      fail($sformatf(
           {
             "%s: %0d records of kind %0d (sources %b) for bank %0d line %h word %0d way %0d,",
             " expected %0d to %0d"
           },
           what,
           n,
           kind,
           src_ok,
           bank,
           l,
           w,
           way,
           min_n,
           max_n
           ));
    end
  endfunction

  // Same as expect_recs, when no record at all is expected.
  task expect_no_recs(string what);
    expect_recs(what, 3'd0, 8'h00, 0, '0, 0, -1, -1, 0, 0);
  endtask

  // The model holds word `w` of line `l` poisoned from now on.
  function void model_poison(bit [33:0] l, int unsigned w);
    env.ref_mem.poison_word({l, 6'(8 * w)}, ctrl.cycle);
  endfunction

  // Beat responses of a whole-line read: returns a mask of the line's 64-bit words whose beats
  // answered SLVERR.
  function bit [7:0] slverr_words(axl_axi_txn t);
    bit [7:0] m;
    int unsigned wpb;
    m   = '0;
    wpb = cfg.port_bytes() / 8;
    foreach (t.rresp[i]) begin
      if (t.rresp[i] == axl_pkg::AXL_RESP_SLVERR) begin
        for (int unsigned k = 0; k < wpb; k++) m[i*wpb+k] = 1'b1;
      end
    end
    return m;
  endfunction

  // The words of a line whose whole-line read beats answer SLVERR when the words of `poisoned`
  // are poisoned (a beat of a 128-bit port carries two words): the form of slverr_words.
  function bit [7:0] slverr_expect(bit [7:0] poisoned);
    bit [7:0] exp;
    int unsigned wpb;
    wpb = cfg.port_bytes() / 8;
    exp = '0;
    for (int unsigned w = 0; w < 8; w++)
    if (poisoned[w]) exp |= 8'(((1 << wpb) - 1) << (w / wpb * wpb));
    return exp;
  endfunction

  // Reads line `l` and checks that exactly the beats holding the words of `poisoned` answer
  // SLVERR (the scoreboard checks the data of the others).
  task read_expect(int p, bit [33:0] l, bit [7:0] poisoned, string what);
    axl_axi_txn t;
    bit [7:0] exp;
    exp = slverr_expect(poisoned);
    t = gen.line_read(p, l, 6'd3);
    t.user = axuser;
    do_txn(t);
    if (slverr_words(t) != exp) begin
      fail($sformatf("%s: line %h: SLVERR on words %b, expected %b", what, l, slverr_words(t), exp
           ));
    end
  endtask

  // Reads the 64-bit word `w` of line `l` in one 8-byte beat and checks its response: SLVERR
  // when `poisoned`, else OKAY (the scoreboard checks the data).
  task read_word(int p, bit [33:0] l, int unsigned w, bit poisoned, string what);
    axl_axi_txn t;
    axl_pkg::axl_resp_e exp;
    exp = poisoned ? axl_pkg::AXL_RESP_SLVERR : axl_pkg::AXL_RESP_OKAY;
    t = gen.make(AXL_TXN_READ, p, {l, 6'(8 * w)}, 0, 3'd3, axl_pkg::AXL_BURST_INCR, 6'd3);
    t.user = axuser;
    do_txn(t);
    if (t.rresp.size() != 1 || t.rresp[0] != exp) begin
      fail($sformatf(
           "%s: line %h word %0d: read %s, expected RRESP %0d", what, l, w, t.sprint(), exp));
    end
  endtask

  // Writes bytes [off, off + n) of line `l` (one beat when they fit in one, else a whole line).
  task write_bytes(int p, bit [33:0] l, bit [5:0] off, int unsigned n);
    axl_axi_txn t;
    if (n >= 64) begin
      t = gen.line_write(p, l, 6'd4);
    end else begin
      t = gen.make(AXL_TXN_WRITE, p, {l, off}, 0, 3'($clog2(n)), axl_pkg::AXL_BURST_INCR, 6'd4);
    end
    t.user = axuser;
    do_txn(t);
    if (t.bresp != axl_pkg::AXL_RESP_OKAY) begin
      fail($sformatf("write %s answered %0d", t.sprint(), t.bresp));
    end
  endtask

  // Gives the top `n` ways to the scratchpad at `base` while the cache holds nothing dirty
  // (registers document, "Scratchpad split"): the ways leave every partition, then SPM_BASE
  // and SPM_WAYS are written and the drain is waited for.
  task spm_setup(int unsigned n, bit [39:0] base);
    bit [15:0] m;
    m = 16'(((1 << n) - 1) << (cfg.num_ways - n));
    for (int k = 0; k < int'(cfg.num_parts); k++) begin
      reg_wr(RegPartWays0 + 12'(4 * k), {16'd0, all_ways() & ~m});
    end
    wait_drain();
    reg_wr(RegSpmBaseLo, base[31:0]);
    reg_wr(RegSpmBaseHi, {24'd0, base[39:32]});
    env.ref_mem.map.spm_base = base;
    reg_wr(RegSpmWays, 32'(m));
    wait_drain();
    env.ref_mem.map.spm_ways = m;
  endtask

  // Line of scratchpad slot `slot`, bank `bank`, set `set` (address map, "Scratchpad window").
  function bit [33:0] spm_line(int unsigned slot, int unsigned bank, int unsigned set);
    axl_ref_map m;
    m = env.ref_mem.map;
    return 34'(m.spm_base >> 6) + ((34'(slot) << (m.bank_w + m.set_w)) |
                                   (34'(set) << m.bank_w) | 34'(bank));
  endfunction

  // Manager-port addresses seen while evict runs: the lines of every AR (a refill: the read
  // that asked for it missed) and of every AW (a write-back) presented on any manager port.
  // Sampled per call; a sampler ends at the first cycle its call is over.
  // The manager-port index is wider than the two-entry interface array it selects.
  /* verilator lint_off UNUSEDSIGNAL */
  task evict_sample(int m, int unsigned call);
    virtual axl_axi_dram_if vif;
    vif = cfg.mem_vif[m];
    while (evict_call == call && evict_watch) begin
      @(vif.sub_cb);
      if (vif.sub_cb.ar_valid === 1'b1) evict_rd_seen[vif.sub_cb.ar_addr[39:6]] = 1'b1;
      if (vif.sub_cb.aw_valid === 1'b1) evict_wr_seen[vif.sub_cb.aw_addr[39:6]] = 1'b1;
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Evicts line `l`, which must be resident and dirty (every caller's is), and checks that it
  // left the cache: its write-back must appear on a manager port, or the test fails. A clean
  // line leaves no trace on the memory side, so evict of a clean line fails too.
  //
  // Tree pseudo-LRU promises no eviction of a given line within a number of concurrent misses
  // of its set (misses choose their victims at S3 among the ways no MSHR holds, before any of
  // them installs), so the reads are not sent at once. Instead the partition of `axuser` is
  // given one way at a time, every way that is not scratchpad (registers document, "Partition
  // change", with the drain polled so that no allocation under the previous mask is in
  // flight), and under each one-way mask a line of the set of `l` is read: its miss has that
  // way as its only candidate (bank document, "Replacement") and replaces whatever line it
  // holds. The read missed when its line's refill appears on a manager port; a read that hit
  // replaced nothing, and the next line is read for that way, at most EvictTries per way. The
  // lines come from a region no test accesses otherwise, each used once per test, with the
  // prefetch hint AXL_PF_NONE. The partition mask is then restored and the drain polled.
  task evict(int p, bit [33:0] l);
    bit [33:0] q[$];
    axl_ref_map m;
    bit [31:0] saved_ways;
    bit [31:0] spm_ways;
    bit [11:0] part_reg;
    bit [4:0] user;
    bit missed;
    int k;
    longint t0;
    m = env.ref_mem.map;
    part_reg = RegPartWays0 + 12'(4 * ((int'(axuser[2:0]) < int'(cfg.num_parts)) ?
                                       int'(axuser[2:0]) : 0));
    user = {2'(axl_pkg::AXL_PF_NONE), axuser[2:0]};
    lines_of_set(EvictBase + 34'(evict_lines) * m.set_stride(), m.bank_of(l), m.set_of(l),
                 EvictTries * int'(cfg.num_ways), q);
    evict_lines += q.size();
    reg_rd(part_reg, saved_ways);
    reg_rd(RegSpmWays, spm_ways);
    evict_call++;
    evict_rd_seen.delete();
    evict_wr_seen.delete();
    evict_watch = 1'b1;
    // One sampler per manager port, each with its own copy of the port index (a variable
    // shared by the forked processes would give them all its last value).
    foreach (env.dram[i]) begin
      automatic int mi = i;
      automatic int unsigned call = evict_call;
      fork
        evict_sample(mi, call);
      join_none
    end
    k = 0;
    for (int unsigned w = 0; w < cfg.num_ways; w++) begin
      if (spm_ways[w]) continue;
      reg_wr(part_reg, 32'(1) << w);
      wait_drain();
      missed = 1'b0;
      for (int n = 0; n < EvictTries && !missed; n++) begin
        axl_axi_txn t;
        t = gen.line_read(p, q[k], 6'(16 + k % 8));
        t.user = user;
        do_txn(t);
        missed = evict_rd_seen.exists(q[k]);
        if (!missed) note($sformatf("evict of line %h: read of line %h hit, way %0d", l, q[k], w));
        k++;
      end
      if (!missed) begin
        fail($sformatf(
             "evict of line %h: none of %0d reads under the one-way mask of way %0d missed",
             l,
             EvictTries,
             w
             ));
      end
    end
    reg_wr(part_reg, saved_ways);
    wait_drain();
    t0 = ctrl.cycle;
    while (!evict_wr_seen.exists(l) && ctrl.cycle - t0 < EvictWbWait) ctrl.wait_cycles(1);
    evict_watch = 1'b0;
    if (!evict_wr_seen.exists(l)) begin
      fail($sformatf(
           {
             "evict of line %h (bank %0d set %0d): no write-back of the line on a manager port",
             " after a miss in each of its set's ways and %0d cycles; it was not evicted"
           },
           l,
           m.bank_of(
               l
           ),
           m.set_of(
               l
           ),
           EvictWbWait
           ));
    end else begin
      note($sformatf("evict of line %h: written back, %0d reads", l, k));
    end
    env.wait_quiet();
  endtask

endclass
