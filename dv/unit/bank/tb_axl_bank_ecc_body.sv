// Body of the bank ECC, scrubber and scratchpad-move testbench, shared by the per-configuration
// tops tb_axl_bank_ecc_gw, tb_axl_bank_ecc_ctl and tb_axl_bank_ecc_smoke. The specification it
// checks is doc/bank.rst ("Arrays", "Errors", "Races", "Write merge buffer") with the record
// fields of doc/registers.rst ("ERR_LOG") and the scratchpad sequence of doc/registers.rst
// ("Scratchpad split with drain") as it reaches one bank.
//
// Error injection is testbench-side only: stored bits of the tag arrays (one RAM per way) and of
// the data array are inverted through hierarchical references while the bank is idle, at the
// layout of doc/bank.rst ("Tag entry", "Data array"). Expected syndromes and check bits come
// from tb_axl_bank_secded_ref, written from doc/common_cells.rst.
// Tests, in order, each on an idle bank with directed requests:
//   stored_format  fills and writes are stored with the documented entry layout and check bits
//   data_corr      single-bit data errors: corrected answers, AXL_ERR_DATA_CORR (line, way,
//                  syndrome), the array corrected in place, a second read reports nothing
//   tag_corr       single-bit tag errors: hits, AXL_ERR_TAG_CORR, entry corrected in place
//   tag_uncorr     double-bit tag error: the way is a miss, AXL_ERR_TAG_LOST, refilled there
//   data_uncorr    double-bit data error: OKAY with rsp.poison naming the word and
//                  AXL_ERR_DATA_UNCORR; the word stored with the poison mark (check bits XOR
//                  0x49); a partial write of it keeps the poison, a full-line write clears
//                  it; an atomic on another word is performed, on the poisoned word SLVERR;
//                  the reproductions of the mark issue (scratchpad writes of other words; a
//                  4-byte write hit then a single-bit upset of another word); an invalidate
//                  drops the poison
//   err_queue      records of three sources in one cycle (S5 data, write-back, S4 tag): a
//                  queue of four, drops, ovf after a drop, the order of the records
//   inj            error injection through inj_i / inj_done_o
//   inj_drain      an armed data injection and a merge-buffer drain of its line's entry that
//                  meets, in its cycle, a write merge, an atomic's line or word, a drop of the
//                  entry or an invalidation of its way at S4: the drain leaves it armed
//   victim         single- and double-bit errors on dirty victims (AXL_ERR_DATA_CORR with the
//                  corrected line written back; AXL_ERR_WB_UNCORR with the line as stored), and
//                  a clean of a line with a single-bit error
//   scrub          the patrol scrubber over a clean bank reports nothing at its interval, then
//                  finds planted single-bit data and tag errors and a double-bit error with no
//                  request to those lines, corrects or reports them
//   scrub_traffic  scrub steps keep being taken under back-to-back request traffic
//   scrub_progress the walk visits every {set, way}: errors planted at the first and last sets
//                  and ways and at each set-index bit are found once each per pass, in walk
//                  order, and again by the next pass
//   spm_move       ways moved to the scratchpad at run time while they hold dirty lines and an
//                  MSHR reservation, then SPM accesses, scrubbing of a scratchpad line, and the
//                  ways returned to the cache
//   fill_poison    words poisoned on the refill beats: rsp.poison, AXL_ERR_MEM_READ, the poison
//                  mark; a write of a whole poisoned word, pending writes covering words or
//                  the line keep the poison; a full-line write (hit, merged into the MSHR or
//                  allocating without a refill) clears it
//   final_compare  a clean of every way of every set leaves memory equal to the reference
// Each test is a task in its own file, tb_axl_bank_ecc_t_<test>.svh, included in this module.
// Memory side (tb_axl_bank_mem.svh): a DRAM model that takes the line at the refill handshake
// and returns it on the fill beat interface in WRAP order from the critical beat, 2 to 12 cycles
// later, 0 to 2 cycles between beats, beats of different refills interleaved; write-backs
// applied with their strobes at the handshake and acknowledged in order. The memory returns
// poison only for words that fill_poison plants (a write-back's poison is not stored, as with a
// memory that ties RUSER low).
// +seed=N picks the random choices (sets, ways, bits, data).
`include "dv/unit/bank/tb_axl_bank_line_mem.svh"
`include "dv/unit/bank/tb_axl_bank_amo_ref.svh"
`include "dv/unit/bank/tb_axl_bank_secded_ref.svh"

module tb_axl_bank_ecc_body #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration under test
    parameter int unsigned BankIdx = 0,  // bank index of the instance
    parameter string CfgName = "gateway"  // name printed in the log
);

  import axl_pkg::*;

  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned Sets = cfg_sets(Cfg);
  localparam int unsigned SetW = cfg_set_w(Cfg);
  localparam int unsigned SelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned TagW = cfg_tag_w(Cfg);
  // Tag entry, LSB first: tag, part, prefetched, dirty, valid (doc/bank.rst "Tag entry").
  localparam int unsigned EntW = TagW + PartW + 3;
  localparam int unsigned PfBit = TagW + PartW;
  localparam int unsigned DirtyBit = TagW + PartW + 1;
  localparam int unsigned ValidBit = TagW + PartW + 2;
  localparam int unsigned TagEccW = secded_ecc_w(EntW);
  localparam int unsigned TagRamW = EntW + TagEccW;
  // The tag array is one single-port RAM (axl_ram_1p, flops in simulation) of one word per set;
  // way w's entry with its check bits is at bits [w*TagRamW +: TagRamW] (axl_bank_tag.sv header).
  localparam int unsigned DataEccW = 8;  // (72,64) code per word
  localparam int unsigned DataRamW = LineBits + WordsPerLine * DataEccW;
  localparam int unsigned WordBits = 64 + DataEccW;  // stored bits of one protected word
  localparam time HalfPeriod = 5;
  localparam longint StallLimit = 20000;  // cycles without progress while a response is owed
  localparam int unsigned MaxErrors = 30;  // failed checks before the run stops
  localparam int unsigned CsrDelay = 6;  // cycles for the bank's registered copies of csr_i
  localparam int unsigned UrgentWait = 255;  // a scrub step goes ahead of requests after this
  localparam int unsigned NoWay = 32'hffff_ffff;  // find_way: the line is not resident
  localparam logic [MaxWays-1:0] WayOne = 1;  // mask of way 0

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [LineBits-1:0] data_t;
  typedef logic [LineBytes-1:0] strb_t;
  typedef logic [TagRamW-1:0] tag_word_t;
  typedef logic [DataRamW-1:0] data_word_t;

  // A request accepted by the bank and not yet answered.
  typedef struct {
    int unsigned             id;
    axl_op_e                 op;
    line_t                   line;
    axl_resp_e               exp_resp;
    bit                      chk_data;
    data_t                   exp;
    logic [WordsPerLine-1:0] dmask;       // words whose data is compared (the others are poisoned)
    bit                      chk_poison;  // rsp.poison must equal exp_poison
    logic [WordsPerLine-1:0] exp_poison;
    longint                  t_acc;
  } pend_t;

  typedef struct {
    line_t line;
    data_t data;
    strb_t strb;
    logic [WordsPerLine-1:0] poison;
    longint t;
  } wb_rec_t;

  // -------------------------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------------------------
  `include "dv/unit/bank/tb_axl_bank_dut.svh"
  `include "dv/unit/bank/tb_axl_bank_mem.svh"

  // -------------------------------------------------------------------------------------------
  // Testbench state
  // -------------------------------------------------------------------------------------------
  tb_axl_bank_line_mem ref_mem;  // reference: every write at its acceptance
  tb_axl_bank_line_mem dram;  // memory behind the bank
  tb_axl_bank_secded_ref tag_code;  // code of a tag entry
  tb_axl_bank_secded_ref data_code;  // code of a 64-bit data word

  longint cycle;
  int unsigned errors;
  bit swept;
  string test_name;

  // Requester side
  axl_req_t send_q[$];
  int unsigned send_id_q[$];
  pend_t pend[int unsigned];  // key: {src, tag}
  int unsigned free_tags[8][$];
  bit holding;
  axl_req_t cur_req;
  int unsigned cur_id;
  int unsigned next_id;
  axl_resp_e res_resp[int unsigned];  // responses by request id
  longint last_progress;
  // Poisoned 64-bit words per cache line and per scratchpad slot (doc/bank.rst, "Errors"):
  // reads answer OKAY with rsp.poison naming them; a write that covers a whole word clears it.
  logic [WordsPerLine-1:0] poisoned[line_t];
  logic [WordsPerLine-1:0] spm_poison[int unsigned];
  axl_rsp_t last_rsp;  // the last response, for the directed checks
  int unsigned n_inj_done;  // inj_done_o pulses since the last command
  axl_resp_e ack_resp;  // response of the acknowledgements of new write-backs
  axl_resp_e clean_resp;  // expected response of a clean
  data_t spm_mem[int unsigned];  // scratchpad lines by {set, way}
  bit spm_known[int unsigned];  // every byte of the slot was written since it became scratchpad

  // Memory side
  logic [WordsPerLine-1:0] dram_poison[line_t];  // poisoned words of the memory's lines
  int unsigned wb_out;
  wb_rec_t wb_log[$];
  line_t refill_log[$];

  // Error records since the last check
  axl_err_rec_t errq[$];
  longint n_err_rec;

  // Observation points of the ECC paths and the scrubber (stimulus coverage only)
  longint n_scrub_obs;
  longint n_tag_fix_obs;
  longint n_data_fix_obs;

  // Random choices of the run
  longint unsigned line_ctr;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s: %s", cycle, test_name, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  function automatic int unsigned set_of(line_t l);
    return 32'(l >> SelW) & (Sets - 1);
  endfunction

  // Tag field of a line: every line-address bit but the set index (doc/bank.rst "Derived
  // sizes").
  function automatic logic [TagW-1:0] tag_of(line_t l);
    line_t hi;
    line_t lo;
    hi = l >> (SelW + SetW);
    lo = l & line_t'((64'(1) << SelW) - 1);
    return TagW'((hi << SelW) | lo);
  endfunction

  // Line address held by a stored tag word of set `set` (its check bits are not needed).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t line_from_tag(int unsigned set, tag_word_t t);
    line_t tag;
    tag = line_t'(t[TagW-1:0]);
    return ((tag >> SelW) << (SelW + SetW)) | (line_t'(set) << SelW) |
        (tag & line_t'((64'(1) << SelW) - 1));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A line of set `set` not used before in the run.
  function automatic line_t new_line(int unsigned set);
    line_t l;
    line_ctr++;
    l = line_t'(line_ctr) << (SelW + SetW);
    l = l | (line_t'(set) << SelW) | line_t'($urandom_range((1 << SelW) - 1));
    return l;
  endfunction

  // Ways is a power of two: the key is {set, way}; high bits of `way` are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned spm_key(int unsigned set, int unsigned way);
    return set * Ways + way;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic data_t rand_data();
    data_t d;
    for (int unsigned i = 0; i < LineBits / 32; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  // Lines equal in the words of `mask`.
  function automatic bit data_eq(data_t a, data_t b, logic [WordsPerLine-1:0] mask);
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      if (mask[w] && a[64*w+:64] !== b[64*w+:64]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random strobes with at least one byte set and one clear.
  function automatic strb_t part_strb();
    strb_t s;
    do s = strb_t'({$urandom(), $urandom()}); while (s == '0 || s == '1);
    return s;
  endfunction

  // `n` distinct bit indices below `width`.
  function automatic void pick_bits(int unsigned n, int unsigned width, ref int unsigned q[$]);
    q.delete();
    while (unsigned'(q.size()) < n) begin
      int unsigned b;
      bit dup;
      b   = $urandom_range(width - 1);
      dup = 1'b0;
      foreach (q[i]) if (q[i] == b) dup = 1'b1;
      if (!dup) q.push_back(b);
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Array access by hierarchical reference (on the falling edge, while the bank is idle)
  // -------------------------------------------------------------------------------------------
  event tag_ev;
  logic [SetW-1:0] tag_acc_set;
  tag_word_t tag_acc_xor[Ways];
  tag_word_t tag_acc_rd[Ways];

  always @(tag_ev) begin : p_tag_acc
    for (int unsigned w = 0; w < Ways; w++) begin
      u_dut.u_tag.u_ram.gen_flops.mem[tag_acc_set][w*TagRamW+:TagRamW] =
          u_dut.u_tag.u_ram.gen_flops.mem[tag_acc_set][w*TagRamW+:TagRamW] ^ tag_acc_xor[w];
      tag_acc_rd[w] = u_dut.u_tag.u_ram.gen_flops.mem[tag_acc_set][w*TagRamW+:TagRamW];
    end
  end

  // Reads every way's tag word of `set` into tag_acc_rd after applying tag_acc_xor, which is
  // cleared afterwards.
  // A set index is a plain integer; only its low SetW bits address the RAM.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic tag_access(int unsigned set);
    @(negedge clk);
    #1;
    tag_acc_set = SetW'(set);
    ->tag_ev;
    #1;
    for (int unsigned w = 0; w < Ways; w++) tag_acc_xor[w] = '0;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic tag_read(int unsigned set);
    for (int unsigned w = 0; w < Ways; w++) tag_acc_xor[w] = '0;
    tag_access(set);
  endtask

  // A way index is a plain integer; only its low bits select the way.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic tag_flip(int unsigned set, int unsigned way, int unsigned bits[$]);
    for (int unsigned w = 0; w < Ways; w++) tag_acc_xor[w] = '0;
    foreach (bits[i]) tag_acc_xor[way][bits[i]] = ~tag_acc_xor[way][bits[i]];
    tag_access(set);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic data_word_t data_peek(int unsigned set, int unsigned way);
    return u_dut.u_data.u_ram.gen_flops.mem[set*Ways+way];
  endfunction

  // Inverts stored bits of 64-bit word `word` of the line at {set, way}: bit b below 64 is data
  // bit b of the word, b = 64 + k its check bit k.
  task automatic data_flip(int unsigned set, int unsigned way, int unsigned word,
                           int unsigned bits[$]);
    data_word_t m;
    @(negedge clk);
    #1;
    m = u_dut.u_data.u_ram.gen_flops.mem[set*Ways+way];
    foreach (bits[i]) begin
      if (bits[i] < 64) m[64*word+bits[i]] = ~m[64*word+bits[i]];
      else m[LineBits+DataEccW*word+bits[i]-64] = ~m[LineBits+DataEccW*word+bits[i]-64];
    end
    u_dut.u_data.u_ram.gen_flops.mem[set*Ways+way] = m;
  endtask

  // Way holding line `l` by its stored tag entry, or NoWay; two ways holding it is a failure.
  task automatic find_way(line_t l, output int unsigned way);
    tag_read(set_of(l));
    way = NoWay;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (tag_acc_rd[w][ValidBit] && tag_acc_rd[w][TagW-1:0] == tag_of(l)) begin
        if (way != NoWay) fail($sformatf("line %h held in ways %0d and %0d", l, way, w));
        way = w;
      end
    end
  endtask

  // The stored entry of `way` in the set of `l` is `l` with the given dirty bit, not
  // prefetched, and its check bits are the code of the entry.
  task automatic check_tag_stored(line_t l, int unsigned way, bit dirty, string what);
    logic [EntW-1:0] bits;
    logic [TagEccW-1:0] ecc;
    tag_read(set_of(l));
    bits = tag_acc_rd[way][EntW-1:0];
    ecc  = tag_acc_rd[way][TagRamW-1:EntW];
    if (!bits[ValidBit] || bits[TagW-1:0] != tag_of(
            l
        ) || bits[DirtyBit] != dirty || bits[PfBit]) begin
      fail($sformatf(
           "%s: stored tag entry of way %0d is %h, expected line %h valid, dirty %0d",
           what,
           way,
           bits,
           l,
           dirty
           ));
    end
    if (ecc != TagEccW'(tag_code.encode(64'(bits)))) begin
      fail($sformatf(
           "%s: stored tag check bits of way %0d are %h, the code of the entry is %h",
           what,
           way,
           ecc,
           tag_code.encode(
               64'(bits)
           )
           ));
    end
  endtask

  // The line at {set, way} holds `exp` with the check bits of every word.
  task automatic check_data_stored(int unsigned set, int unsigned way, data_t exp, string what);
    data_word_t m;
    @(negedge clk);
    #1;
    m = data_peek(set, way);
    for (int unsigned k = 0; k < WordsPerLine; k++) begin
      logic [63:0] d;
      logic [DataEccW-1:0] e;
      d = m[64*k+:64];
      e = m[LineBits+DataEccW*k+:DataEccW];
      if (d !== exp[64*k+:64] || e !== DataEccW'(data_code.encode(d))) begin
        fail($sformatf(
             "%s: stored word %0d of {set %0d, way %0d} is %h check %h, expected %h check %h",
             what,
             k,
             set,
             way,
             d,
             e,
             exp[64*k+:64],
             data_code.encode(
                 exp[64*k+:64]
             )
             ));
      end
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Requests
  // -------------------------------------------------------------------------------------------
  function automatic int unsigned send(axl_req_t r);
    if (r.setway || r.op == AXL_OP_SPM_READ || r.op == AXL_OP_SPM_WRITE) begin
      r.bank_valid = 1'b1;
      r.bank = BankW'(BankIdx);
    end
    if (r.op == AXL_OP_CLEAN || r.op == AXL_OP_INVAL || r.op == AXL_OP_CLEAN_INVAL) begin
      r.src = AXL_SRC_MAINT;
    end
    // need_words: the whole line, as all ones or as zero (which counts as all ones).
    r.need_words = $urandom_range(1) ? '1 : '0;
    next_id++;
    if (pend.num() == 0 && send_q.size() == 0 && !holding) last_progress = cycle;
    send_q.push_back(r);
    send_id_q.push_back(next_id);
    return next_id;
  endfunction

  function automatic axl_req_t mk(axl_op_e op, line_t l, logic [PartW-1:0] part);
    axl_req_t r;
    r = '0;
    r.op = op;
    r.addr = {l, 6'($urandom_range(LineBytes - 1))};
    r.src = axl_src_e'($urandom_range(Cfg.NumPorts - 1));
    r.alloc = 1'b1;
    r.part = part;
    return r;
  endfunction

  function automatic int unsigned rd(line_t l, logic [PartW-1:0] part);
    return send(mk(AXL_OP_READ, l, part));
  endfunction

  function automatic int unsigned wr(line_t l, strb_t strb, logic [PartW-1:0] part);
    axl_req_t r;
    r = mk(AXL_OP_WRITE, l, part);
    r.wdata = rand_data();
    r.wstrb = strb;
    return send(r);
  endfunction

  function automatic int unsigned maint(axl_op_e op, line_t l);
    axl_req_t r;
    r = mk(op, l, '0);
    r.addr[OffW-1:0] = '0;
    return send(r);
  endfunction

  // Index arguments are plain integers; only the bits of a way index reach the request.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned maint_setway(axl_op_e op, int unsigned set, int unsigned way);
    axl_req_t r;
    r = mk(op, line_t'(set) << SelW, '0);
    r.addr[OffW-1:0] = '0;
    r.setway = 1'b1;
    r.way = WayW'(way);
    return send(r);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index arguments are plain integers; only the bits of a way index reach the request.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned spm(bit write, int unsigned set, int unsigned way, strb_t strb);
    axl_req_t r;
    r = mk(write ? AXL_OP_SPM_WRITE : AXL_OP_SPM_READ, line_t'(set) << SelW, '0);
    r.way = WayW'(way);
    if (write) begin
      r.wdata = rand_data();
      r.wstrb = strb;
    end
    return send(r);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // An atomic add of 8 bytes at a random aligned word of `l`.
  function automatic int unsigned amo_add(line_t l);
    axl_req_t r;
    int unsigned off;
    r = mk(AXL_OP_ATOMIC, l, '0);
    off = 8 * $urandom_range(WordsPerLine - 1);
    r.addr[OffW-1:0] = 6'(off);
    r.amo_op = AXL_AMO_ADD;
    r.amo_size = 2'd3;
    r.amo_ret = 1'b1;
    r.wdata = rand_data();
    r.wstrb = '0;
    for (int unsigned b = 0; b < 8; b++) r.wstrb[off+b] = 1'b1;
    return send(r);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Driving, on the falling edge
  // -------------------------------------------------------------------------------------------
  function automatic void drive_req();
    if (!holding && send_q.size() > 0 && free_tags[send_q[0].src].size() > 0) begin
      cur_req = send_q.pop_front();
      cur_id = send_id_q.pop_front();
      cur_req.tag = ReqTagW'(free_tags[cur_req.src].pop_front());
      holding = 1'b1;
    end
    req_valid = holding;
    req = cur_req;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Checking, after the inputs of the cycle have settled
  // -------------------------------------------------------------------------------------------
  // The reference at the acceptance of a request: what its response must be.
  function automatic void on_req();
    pend_t p;
    int unsigned k;
    line_t l;
    l = line_of(req.addr);
    k = key_of(req.src, req.tag);
    if (pend.exists(k))
      fail($sformatf("testbench: tag %0d of source %0d reused", req.tag, req.src));
    p.id = cur_id;
    p.op = req.op;
    p.line = l;
    p.exp_resp = AXL_RESP_OKAY;
    p.chk_data = 1'b0;
    p.exp = '0;
    p.dmask = '1;
    p.chk_poison = 1'b0;
    p.exp_poison = '0;
    p.t_acc = cycle;
    case (req.op)
      AXL_OP_READ: begin
        // OKAY with rsp.poison naming the poisoned words; the other words are checked.
        p.chk_data = 1'b1;
        p.exp = ref_mem.read(l);
        p.chk_poison = 1'b1;
        p.exp_poison = poisoned.exists(l) ? poisoned[l] : '0;
        p.dmask = ~p.exp_poison;
      end
      AXL_OP_WRITE: begin
        ref_mem.write(l, req.wdata, req.wstrb);
        // The poison rule (architecture, "Poison and error containment"): only a full-line
        // write, all 64 strobes of this one request, clears the line's poison; any other write
        // leaves every poisoned word poisoned, a write of all eight bytes of a word included.
        if (poisoned.exists(l) && req.wstrb == '1) poisoned.delete(l);
      end
      AXL_OP_ATOMIC: begin
        logic [WordsPerLine-1:0] m;
        m = poisoned.exists(l) ? poisoned[l] : '0;
        if (m[req.addr[OffW-1:3]]) begin
          // Its operand word is poisoned: SLVERR, nothing written.
          p.exp_resp = AXL_RESP_SLVERR;
        end else begin
          // Performed on a clean operand word; answered with the old line and its poison, and
          // the result keeps the poison of the other words.
          p.chk_data = 1'b1;
          p.exp = ref_mem.read(l);
          p.chk_poison = 1'b1;
          p.exp_poison = m;
          p.dmask = ~m;
          ref_mem.write(l, tb_axl_bank_amo_ref::apply(req, p.exp), '1);
        end
      end
      AXL_OP_SPM_READ, AXL_OP_SPM_WRITE: begin
        int unsigned sk;
        sk = spm_key(32'(req.addr[OffW+SelW+:SetW]), 32'(req.way));
        if (32'(req.way) >= Ways || !csr.spm_ways[req.way]) begin
          p.exp_resp = AXL_RESP_DECERR;
        end else begin
          if (!spm_mem.exists(sk)) spm_mem[sk] = '0;
          if (req.op == AXL_OP_SPM_WRITE) begin
            for (int unsigned by = 0; by < LineBytes; by++) begin
              if (req.wstrb[by]) spm_mem[sk][8*by+:8] = req.wdata[8*by+:8];
            end
            if (req.wstrb == '1) spm_known[sk] = 1'b1;
            // The same poison rule as a cache write: only a full-line SPM_WRITE clears it.
            if (spm_poison.exists(sk) && req.wstrb == '1) spm_poison.delete(sk);
          end
          p.exp = spm_mem[sk];
          p.chk_data = (req.op == AXL_OP_SPM_READ) && spm_known.exists(sk);
          if (req.op == AXL_OP_SPM_READ && spm_poison.exists(sk)) begin
            p.chk_poison = 1'b1;
            p.exp_poison = spm_poison[sk];
            p.dmask = ~spm_poison[sk];
          end
        end
      end
      // A clean that pushed its line answers its write-back's acknowledgement (doc/bank.rst,
      // S3 action MRSP): the test that acknowledges write-backs with an error sets clean_resp.
      AXL_OP_CLEAN: p.exp_resp = clean_resp;
      AXL_OP_PREFETCH, AXL_OP_INVAL, AXL_OP_CLEAN_INVAL: ;  // OKAY
      default: p.exp_resp = AXL_RESP_SLVERR;  // an encoding outside axl_op_e
    endcase
    pend[k] = p;
    holding = 1'b0;
    last_progress = cycle;
  endfunction

  function automatic void on_rsp();
    pend_t p;
    int unsigned k;
    k = key_of(rsp.src, rsp.tag);
    if (!pend.exists(k)) begin
      fail($sformatf("response to source %0d tag %0d with no request outstanding", rsp.src, rsp.tag
           ));
      return;
    end
    p = pend[k];
    last_rsp = rsp;
    if (rsp.op != p.op) fail($sformatf("response op %s to a %s", rsp.op.name(), p.op.name()));
    if (p.chk_poison && rsp.resp == p.exp_resp && rsp.poison !== p.exp_poison) begin
      fail($sformatf(
           "%s of line %h (request %0d): rsp.poison %b, expected %b",
           p.op.name(),
           p.line,
           p.id,
           rsp.poison,
           p.exp_poison
           ));
    end
    if (rsp.resp != p.exp_resp) begin
      fail($sformatf(
           "%s of line %h (request %0d) answered %s, expected %s",
           p.op.name(),
           p.line,
           p.id,
           rsp.resp.name(),
           p.exp_resp.name()
           ));
    end else if (p.chk_data && !data_eq(rsp.rdata, p.exp, p.dmask)) begin
      int unsigned shown;
      fail($sformatf("%s of line %h (request %0d): data mismatch", p.op.name(), p.line, p.id));
      shown = 0;
      for (int unsigned by = 0; by < LineBytes && shown < 4; by++) begin
        if (p.dmask[by/8] && rsp.rdata[8*by+:8] !== p.exp[8*by+:8]) begin
          $display("  byte %0d: got %h expected %h", by, rsp.rdata[8*by+:8], p.exp[8*by+:8]);
          shown++;
        end
      end
    end
    res_resp[p.id] = rsp.resp;
    pend.delete(k);
    free_tags[rsp.src].push_back(32'(rsp.tag));
    last_progress = cycle;
  endfunction

  function automatic void on_refill();
    line_t l;
    if (32'(refill.bank) != BankIdx) fail($sformatf("refill_o.bank %0d", refill.bank));
    l = line_of(refill.addr);
    bm_start(refill.mshr, l, refill.addr[OffW-1:0], dram.read(l), dram_poison.exists(l
             ) ? dram_poison[l] : '0, 1'b0);
    refill_log.push_back(l);
  endfunction

  function automatic void on_wb();
    ack_rec_t a;
    if (32'(wb.bank) != BankIdx) fail($sformatf("wb_o.bank %0d", wb.bank));
    dram.write(wb.line, wb.data, wb.strb);
    // The memory keeps poison only of the lines a test planted it in; a word written whole takes
    // the write-back's poison flag, one written in part keeps its own.
    if (dram_poison.exists(wb.line)) begin
      for (int unsigned w = 0; w < WordsPerLine; w++) begin
        if (&wb.strb[8*w+:8]) dram_poison[wb.line][w] = wb.poison[w];
      end
    end
    wb_log.push_back('{line: wb.line, data: wb.data, strb: wb.strb, poison: wb.poison, t: cycle
                     });
    a.wb   = wb.wb;
    a.line = wb.line;
    a.resp = ack_resp;
    a.due  = cycle + longint'($urandom_range(8, 1));
    ack_q.push_back(a);
    wb_out++;
  endfunction

  function automatic void observe();
    if ($isunknown({req_ready, rsp_valid, refill_valid, wb_valid, err_valid, idle})) begin
      fail("a valid, ready or idle_o output is X");
    end
    if (err_valid && $isunknown(err)) fail("err_o has X bits");
    if ($isunknown({pf_evt_valid, wr_obs_valid, mshr_free})) fail("a side output is X");
    if (pf_evt_valid && $isunknown(pf_evt)) fail("pf_evt_o has X bits");
    if (wr_obs_valid && $isunknown(wr_obs_line)) fail("wr_obs_line_o has X bits");
    if (32'(mshr_free) > Cfg.NumMshr) fail($sformatf("mshr_free_o %0d", mshr_free));
    if (req_ready) swept = 1'b1;
    if (u_dut.obs_scrub === 1'b1) n_scrub_obs++;
    if (u_dut.obs_tag_fix === 1'b1) n_tag_fix_obs++;
    if (u_dut.obs_data_fix === 1'b1) n_data_fix_obs++;
    if (wb_ack_valid) wb_out--;
    if (inj_done === 1'b1) n_inj_done++;
    if (wb_valid && wb_ready) on_wb();
    if (refill_valid && refill_ready) on_refill();
    bm_done.delete();
    if (req_valid && req_ready) on_req();
    if (rsp_valid && rsp_ready) on_rsp();
    if (err_valid) begin
      if (32'(err.bank) != BankIdx) fail($sformatf("err_o.bank %0d", err.bank));
      errq.push_back(err);
      n_err_rec++;
      $display("cycle %0d: error record %s line %h way %0d syndrome %h", cycle, err.kind.name(),
               err.line, err.way, err.syndrome);
    end
  endfunction

  initial begin
    cycle = 0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b0;
    refill_ready = 1'b0;
    fill_beat_valid = 1'b0;
    fill_beat = '0;
    wb_ready = 1'b0;
    wb_ack_valid = 1'b0;
    wb_ack = '0;
    forever begin
      @(negedge clk);
      cycle++;
      if (!rst_n) continue;
      drive_req();
      bm_drive();
      ack_drive();
      rsp_ready = 1'b1;
      refill_ready = 1'b1;
      wb_ready = 1'b1;
      #2;
      observe();
    end
  end

  // -------------------------------------------------------------------------------------------
  // Waits and record checks
  // -------------------------------------------------------------------------------------------
  task automatic wait_answered();
    while (pend.num() > 0 || holding || send_q.size() > 0) begin
      @(posedge clk);
      if (cycle - last_progress > StallLimit) begin
        fail($sformatf("deadlock: %0d requests unanswered for %0d cycles", pend.num(), StallLimit));
        finish();
      end
    end
  endtask

  task automatic wait_quiet();
    longint t0;
    t0 = cycle;
    wait_answered();
    while (!(idle === 1'b1 && bm_order.size() == 0 && ack_q.size() == 0 && wb_out == 0)) begin
      @(posedge clk);
      if (cycle - t0 > StallLimit) begin
        fail($sformatf("the bank did not become idle in %0d cycles", StallLimit));
        finish();
      end
    end
    // Records of the last operation leave a cycle after it.
    repeat (2) @(posedge clk);
  endtask

  // One request on a quiet bank; returns when it is answered and the bank is idle.
  task automatic one(int unsigned id);
    if (id == 0) fail("testbench: no request sent");
    wait_quiet();
  endtask

  task automatic cycles(longint n);
    for (longint i = 0; i < n; i++) @(posedge clk);
  endtask

  // Removes the records of `kind`, `way` and line `l` (for tag records also the set index in
  // the low bits, doc/registers.rst "ERR_LOG fields") and returns how many there were; with
  // `chk_syn` each must carry `syn`.
  function automatic int unsigned take_recs(axl_err_kind_e kind, line_t l, int unsigned way,
                                            bit chk_syn, logic [7:0] syn);
    int unsigned  n;
    axl_err_rec_t keep[$];
    n = 0;
    foreach (errq[i]) begin
      bit tag_kind;
      bit line_ok;
      tag_kind = (kind == AXL_ERR_TAG_CORR) || (kind == AXL_ERR_TAG_UNCORR) ||
          (kind == AXL_ERR_TAG_LOST);
      line_ok = (errq[i].line == l) || (tag_kind && errq[i].line == line_t'(set_of(l)));
      if (errq[i].kind == kind && line_ok && 32'(errq[i].way) == way) begin
        if (chk_syn && errq[i].syndrome != syn) begin
          fail($sformatf(
               "%s record of line %h way %0d: syndrome %h, expected %h",
               kind.name(),
               l,
               way,
               errq[i].syndrome,
               syn
               ));
        end
        n++;
      end else begin
        keep.push_back(errq[i]);
      end
    end
    errq = keep;
    return n;
  endfunction

  function automatic void expect_recs(string what, axl_err_kind_e kind, line_t l, int unsigned way,
                                      bit chk_syn, logic [7:0] syn, int unsigned min_n,
                                      int unsigned max_n);
    int unsigned n;
    n = take_recs(kind, l, way, chk_syn, syn);
    if (n < min_n || n > max_n) begin
      fail($sformatf(
           "%s: %0d %s records of line %h way %0d, expected %0d to %0d",
           what,
           n,
           kind.name(),
           l,
           way,
           min_n,
           max_n
           ));
    end
  endfunction

  function automatic void expect_no_recs(string what);
    foreach (errq[i]) begin
      fail($sformatf(
           "%s: unexpected error record %s line %h way %0d syndrome %h",
           what,
           errq[i].kind.name(),
           errq[i].line,
           errq[i].way,
           errq[i].syndrome
           ));
    end
    errq.delete();
  endfunction

  // The write-backs since the log was cleared are one whole-line write-back of each line of
  // `lines`, with data `datas`.
  function automatic void expect_wbs(string what, line_t lines[$], data_t datas[$]);
    bit seen[int unsigned];
    foreach (wb_log[i]) begin
      int unsigned found;
      bit have;
      found = 0;
      have  = 1'b0;
      for (int unsigned j = 0; j < unsigned'(lines.size()); j++) begin
        if (lines[j] == wb_log[i].line && !seen.exists(j)) begin
          found = j;
          have  = 1'b1;
        end
      end
      if (!have) begin
        fail($sformatf("%s: unexpected write-back of line %h", what, wb_log[i].line));
      end else begin
        seen[found] = 1'b1;
        if (wb_log[i].strb != '1) begin
          fail($sformatf(
               "%s: write-back of line %h with strobes %h", what, wb_log[i].line, wb_log[i].strb));
        end
        if (wb_log[i].data !== datas[found]) begin
          fail($sformatf(
               "%s: write-back of line %h carries %h, expected %h",
               what,
               wb_log[i].line,
               wb_log[i].data,
               datas[found]
               ));
        end
      end
    end
    for (int unsigned j = 0; j < unsigned'(lines.size()); j++) begin
      if (!seen.exists(j)) fail($sformatf("%s: no write-back of line %h", what, lines[j]));
    end
  endfunction

  function automatic void set_test(string name);
    test_name = name;
    $display("cycle %0d: test %s", cycle, name);
  endfunction

  task automatic set_part_ways(int unsigned p, logic [MaxWays-1:0] m);
    @(negedge clk);
    csr.part_ways[p] = m;
    cycles(longint'(CsrDelay));
  endtask

  // A resident line of a new random set, clean (read) or dirty (partial write), and its way.
  task automatic make_resident(bit dirty, output line_t l, output int unsigned way);
    int unsigned set;
    set = $urandom_range(Sets - 1);
    l   = new_line(set);
    if (dirty) one(wr(l, part_strb(), '0));
    else one(rd(l, '0));
    find_way(l, way);
    if (way == NoWay)
      fail($sformatf("line %h not resident after its %s", l, dirty ? "write" : "read"));
  endtask

  `include "dv/unit/bank/tb_axl_bank_ecc_t_stored_format.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_data_corr.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_tag_corr.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_tag_uncorr.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_data_uncorr.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_victim.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_err_queue.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_inj.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_inj_drain.svh"

  // A record of `kind`, `way` and line `l` (or its set index) has arrived.
  function automatic bit has_rec(axl_err_kind_e kind, line_t l, int unsigned way);
    foreach (errq[i]) begin
      if (errq[i].kind == kind && 32'(errq[i].way) == way &&
          (errq[i].line == l || errq[i].line == line_t'(set_of(
              l
          )))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Waits up to `limit` cycles for a record of `kind`, `l`, `way` without requests.
  task automatic wait_rec(axl_err_kind_e kind, line_t l, int unsigned way, longint limit,
                          output bit found);
    longint t0;
    t0 = cycle;
    found = has_rec(kind, l, way);
    while (!found && cycle - t0 < limit) begin
      @(posedge clk);
      found = has_rec(kind, l, way);
    end
  endtask

  // Brings line `l` back into way `w` (partition 1 limited to that way), so that a fill
  // overwrites the whole stored line there.
  task automatic rehome(line_t l, int unsigned w);
    int unsigned wn;
    logic [MaxWays-1:0] m;
    m = csr.part_ways[1];
    set_part_ways(1, WayOne << w);
    one(rd(l, 3'd1));
    set_part_ways(1, m);
    find_way(l, wn);
    if (wn != w) fail($sformatf("line %h refilled into way %0d, expected %0d", l, wn, w));
  endtask

  // The interval is written before the enable, as software does with two register writes (the
  // interval counter loads the interval while scrubbing is off).
  // The interval register is 16 bits wide.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic set_scrub(bit en, int unsigned interval);
    @(negedge clk);
    csr.scrub_interval = 16'(interval);
    cycles(longint'(CsrDelay));
    @(negedge clk);
    csr.scrub_enable = en;
    cycles(longint'(CsrDelay));
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  `include "dv/unit/bank/tb_axl_bank_ecc_t_scrub.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_scrub_traffic.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_scrub_progress.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_spm_move.svh"

  `include "dv/unit/bank/tb_axl_bank_ecc_t_fill_poison.svh"

  // -------------------------------------------------------------------------------------------
  // Run
  // -------------------------------------------------------------------------------------------
  // Every line the testbench wrote is in memory after a clean of every way of every set.
  task automatic final_compare();
    set_test("final_compare");
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < Ways; w++) void'(maint_setway(AXL_OP_CLEAN, s, w));
    end
    wait_quiet();
    begin
      bit keys[line_t];
      int unsigned diffs;
      ref_mem.add_keys(keys);
      diffs = 0;
      foreach (keys[l]) begin
        if (dram.read(l) !== ref_mem.read(l)) begin
          if (diffs < 4) $display("  line %h: memory differs from the reference", l);
          diffs++;
        end
      end
      if (diffs != 0) fail($sformatf("%0d lines of memory differ from the reference", diffs));
    end
    expect_no_recs("final clean");
  endtask

  task automatic finish();
    $display("bank ECC %s: %0d error records, %0d scrub steps, %0d tag fixes, %0d data fixes",
             CfgName, n_err_rec, n_scrub_obs, n_tag_fix_obs, n_data_fix_obs);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(int'(seed)));
    errors = 0;
    test_name = "reset";
    ref_mem = new();
    dram = new();
    tag_code = new(EntW);
    data_code = new(64);
    if (tag_code.ecc_w != TagEccW || data_code.ecc_w != DataEccW) begin
      fail($sformatf(
           "check widths %0d and %0d differ from the configuration's %0d and %0d",
           tag_code.ecc_w,
           data_code.ecc_w,
           TagEccW,
           DataEccW
           ));
    end
    for (int unsigned s = 0; s < 8; s++) begin
      for (int unsigned t = 0; t < 2 ** ReqTagW; t++) free_tags[s].push_back(t);
    end
    for (int unsigned w = 0; w < Ways; w++) tag_acc_xor[w] = '0;
    line_ctr = 64'($urandom_range(1 << 16)) << 8;
    csr = '0;
    inj = '0;
    n_inj_done = 0;
    // Memory side: refill beats 2 to 12 cycles after the handshake, 0 to 2 cycles apart,
    // interleaved; acknowledgements in order.
    bm_init();
    bm_first_lo = 2;
    bm_first_hi = 12;
    bm_gap_lo = 0;
    bm_gap_hi = 2;
    ack_in_order = 1'b1;
    ack_resp = AXL_RESP_OKAY;
    clean_resp = AXL_RESP_OKAY;
    csr.hash_mask[0] = 32'h5555_5555;
    csr.hash_mask[1] = 32'haaaa_aaaa;
    csr.scrub_interval = 16'd1024;
    for (int unsigned p = 0; p < MaxParts; p++) begin
      for (int unsigned w = 0; w < Ways; w++) csr.part_ways[p][w] = 1'b1;
    end
    holding = 1'b0;
    wb_out = 0;
    next_id = 0;
    n_err_rec = 0;
    n_scrub_obs = 0;
    n_tag_fix_obs = 0;
    n_data_fix_obs = 0;
    swept = 1'b0;
    cur_req = '0;
    cur_id = 0;
    $display("bank ECC %s, bank index %0d, seed %0d", CfgName, BankIdx, seed);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    while (!swept) begin
      @(posedge clk);
      if (cycle > longint'(Sets * Ways) + 1000) begin
        fail("req_ready_o never rose after reset");
        finish();
      end
    end
    last_progress = cycle;
    t_stored_format();
    t_data_corr();
    t_tag_corr();
    t_tag_uncorr();
    t_data_uncorr();
    t_victim();
    t_err_queue();
    t_inj();
    t_inj_drain();
    t_scrub();
    t_scrub_traffic();
    t_scrub_progress();
    t_spm_move();
    t_fill_poison();
    final_compare();
    if (n_data_fix_obs == 0) fail("obs_data_fix never seen");
    if (n_tag_fix_obs == 0) fail("obs_tag_fix never seen");
    if (n_scrub_obs == 0) fail("obs_scrub never seen");
    finish();
  end

  // Watchdog on simulated time.
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2_000_000;
    /* verilator lint_off ZERODLY */
    #(limit * 2 * HalfPeriod);
    /* verilator lint_on ZERODLY */
    $fatal(1, "watchdog: test did not finish in %0d cycles", limit);
  end

endmodule
