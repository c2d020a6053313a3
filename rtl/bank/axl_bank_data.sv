// Data array of one bank with SECDED per 64-bit word, per-word poison, and the write merge buffer.
//
// Array: one single-port RAM of Sets * Ways words of 576 bits ({check bits of words 7..0, data
// words 7..0}), address {set, way}. S4 owns the port: a read for the operation in S4, a write of
// a FILL's line, or else a drain of the merge buffer; the reset sweep (one cycle behind the
// front's) writes a zero line with its check bits into every word. The port's request, write
// enable and address are decided at S3 for the next cycle (nx_*) and registered inside the RAM
// wrapper (RegCtl), one copy per macro column, so that the macros' control and address pins
// come from flops of their own. Writes are encoded here; a poisoned word is
// stored with its check bits XOR PoisonEcc, whose syndrome is odd with a position beyond the
// code (doc/bank.rst, "Errors"): it decodes as uncorrectable, and so does any upset of one bit.
// Injection: an armed injection flips codeword bits of one word in the next array write (or the
// next write of its {set, way}) whose line a later access reads from the array: a FILL's install,
// or a drain whose entry is neither written again nor dropped in that cycle and whose way the S4
// operation does not invalidate; decided in the write's cycle from registered values; inj_done_o
// pulses the cycle after.
// S5: the read data is decoded and corrected; a merge-buffer entry of the same {set, way}
// replaces it (forwarding). base_o is the current line for the operation in S5, base_poison_o
// its uncorrectable or poisoned words. Merge buffer: lookup and drop at the S5 address, one write
// per cycle at wmb_addr_i (S5: a merged write, an atomic's line or a corrected line; S6: the word
// of an atomic result).
// Latency: read at S4, base_o at S5 (combinational after the RAM output).
`include "axl_assert.svh"

module axl_bank_data #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned AddrW = axl_pkg::cfg_set_w(Cfg) + axl_pkg::cfg_way_w(Cfg),
    localparam int unsigned WmbDepth = axl_bank_pkg::wmb_depth(Cfg),
    localparam int unsigned WmbCntW = $clog2(WmbDepth + 1),
    localparam int unsigned WordIdxW = $clog2(axl_pkg::WordsPerLine)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // S3: the operation entering S4
    input logic nx_rd_i,  // reads the line at nx_addr_i
    input logic nx_fill_i,  // writes its fill line at nx_addr_i
    input logic [AddrW-1:0] nx_addr_i,  // {set, way}
    // S4
    input logic [axl_pkg::LineBits-1:0] fill_line_i,  // line to install
    input logic [axl_pkg::WordsPerLine-1:0] fill_poison_i,  // its poisoned words
    input logic sweep_en_i,  // reset sweep: write a zero line (in the next cycle)
    input logic [AddrW-1:0] sweep_addr_i,  // {set, way} being swept
    output logic drain_o,  // merge-buffer drain in this cycle
    input logic s4_inval_i,  // the S4 operation writes its way's tag invalid
    input logic [AddrW-1:0] s4_addr_i,  // {set, way} of the S4 operation
    input logic s5_wmb_upd_i,  // the S5 operation may write a line into or drop s5_addr_i's entry
    input logic s6_wmb_wr_i,  // the S6 atomic writes its word into the entry of s6_addr_i
    input logic [AddrW-1:0] s6_addr_i,  // {set, way} of the S6 atomic
    // Error injection (inj_i.valid: a command for this bank)
    // Only the data fields and the low set and way bits of inj_i are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_inj_t inj_i,  // injection command
    /* verilator lint_on UNUSEDSIGNAL */
    output logic inj_done_o,  // data injection performed
    // S5
    input logic [AddrW-1:0] s5_addr_i,  // {set, way} of the op in S5
    output logic [axl_pkg::LineBits-1:0] base_o,  // current line
    output logic [axl_pkg::WordsPerLine-1:0] base_poison_o,  // its uncorrectable words
    output logic fwd_o,  // taken from the merge buffer
    output logic arr_uncorr_o,  // array read: a word uncorrectable
    output logic [axl_pkg::WordsPerLine-1:0] arr_uncorr_w_o,  // array read: uncorrectable words
    output logic arr_err_o,  // array read: a word in error
    output logic arr_fix_o,  // array read: rewrite the line
    output logic [7:0] arr_syn_o,  // syndrome of the reported word
    output logic [WordIdxW-1:0] arr_word_o,  // reported word
    input logic wmb_wr_i,  // store wmb_data_i for wmb_addr_i
    input logic wmb_word_i,  // only its word wmb_widx_i (atomic result)
    input logic [axl_bank_pkg::LineWordW-1:0] wmb_widx_i,  // that word
    input logic [AddrW-1:0] wmb_addr_i,  // {set, way} of the write
    input logic [axl_pkg::LineBits-1:0] wmb_data_i,  // line, or the word in every word
    input logic [axl_pkg::WordsPerLine-1:0] wmb_poison_i,  // its uncorrectable words
    input logic wmb_drop_i,  // drop the entry of s5_addr_i
    // Merge-buffer status
    output logic [WmbCntW-1:0] wmb_count_o,  // entries held
    output logic wmb_free_evt_o  // an entry was freed
);

  import axl_pkg::*;

  localparam int unsigned Words = cfg_sets(Cfg) * Cfg.NumWays;
  localparam int unsigned SetW = cfg_set_w(Cfg);
  localparam int unsigned WaySelW = cfg_way_w(Cfg);
  localparam int unsigned EccW = secded_ecc_w(64);
  localparam int unsigned HamW = EccW - 1;
  localparam int unsigned CwW = 64 + EccW;  // codeword bits of one word
  localparam int unsigned RamW = LineBits + WordsPerLine * EccW;
  // Poison mark: check bits 0, 3 and 6 inverted. Hamming syndrome 73 (beyond the last codeword
  // position, 71) with odd overall parity: uncorrectable; one more flipped bit at position p
  // gives syndrome 73 ^ p (never 0, since p <= 71) with even parity: still uncorrectable.
  localparam logic [7:0] PoisonEcc = 8'h49;
  localparam logic [EccW-1:0] PoisonSyn = {^PoisonEcc, PoisonEcc[HamW-1:0]};
  localparam int unsigned LastPos = 64 + HamW;

  logic                    drain_valid;  // a drain in this cycle (planned at S3)
  logic [       AddrW-1:0] drain_next_addr;  // entry to drain in the next cycle, if planned
  logic [    LineBits-1:0] drain_data;
  logic [WordsPerLine-1:0] drain_poison;
  logic [    LineBits-1:0] wr_plain;
  logic [WordsPerLine-1:0] wr_poison;
  logic [        RamW-1:0] wr_word;
  logic [        RamW-1:0] rd_word;
  // Registered port: owner of this cycle, decided in the previous one. The macros' request,
  // write enable and address pins are driven by the wrapper's registers (req_d, we_d, addr_d
  // presented a cycle early); the owner flags select the write data, and addr_q (the
  // address of this cycle's access, a copy for the injection compare) drives no macro pin.
  logic                    rd_q;
  logic                    fill_q;
  logic                    sweep_q;
  logic [       AddrW-1:0] addr_q;
  logic                    drain_plan;
  logic                    drain_next;  // the merge buffer has an entry to drain next cycle
  logic                    port_op;  // the operation entering S4 uses the port
  logic                    req_d;
  logic                    we_d;
  logic [       AddrW-1:0] addr_d;

  // ---------------------------------------------------------------------------------------------
  // Error injection: armed by a data command, fired by the next matching array write
  // ---------------------------------------------------------------------------------------------
  logic                    inj_arm_q;
  logic                    inj_setway_q;
  logic [       AddrW-1:0] inj_addr_q;
  logic [    WordIdxW-1:0] inj_word_q;
  logic [         CwW-1:0] inj_mask_q;
  logic [         CwW-1:0] inj_mask_d;
  logic                    inj_new;
  logic                    inj_fire;  // the write of this cycle carries the injection
  logic                    drain_stays;  // the drained line is read from the array next
  logic                    inj_done_q;

  assign inj_new = inj_i.valid;

  // Codeword bits to flip: bitpos, and bitpos + 1 (wrapping to bit 0) for a double error.
  always_comb begin : p_inj_mask
    for (int unsigned b = 0; b < CwW; b++) begin
      inj_mask_d[b] = (32'(inj_i.bitpos) == b) ||
                      (inj_i.dbl && ((32'(inj_i.bitpos) + 1 == b) ||
                                     ((32'(inj_i.bitpos) == CwW - 1) && (b == 0))));
    end
  end

  // Decided in the write's own cycle from registers (owner flags, access addresses, the armed
  // command), so that no path from the S3 decision reaches it: the next write other than the
  // sweep, or the next write of its {set, way}, that a later read or scrub of the line finds in
  // the array. A drain does not fire it when its entry stays in the merge buffer (a line or word
  // written into it in the drain cycle: reads take the entry, and its next drain replaces the
  // word) or its line leaves the cache (the entry dropped in the drain cycle, or the way made
  // invalid by the S4 operation): the injection stays armed for a later write. A fix write at
  // S5 never meets the draining entry, which forwarding finds. A command arriving in this cycle
  // is armed for later writes; this write takes the command armed before it.
  assign drain_stays = drain_valid && !(s4_inval_i && (s4_addr_i == addr_q)) &&
                       !(s5_wmb_upd_i && (s5_addr_i == addr_q)) &&
                       !(s6_wmb_wr_i && (s6_addr_i == addr_q));
  assign inj_fire = inj_arm_q && (fill_q || drain_stays) &&
                    (!inj_setway_q || (addr_q == inj_addr_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_inj_ctrl
    if (!rst_ni) begin
      inj_arm_q  <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      // A new command replaces an armed one; a tag command disarms the data injection.
      if (inj_new) begin
        inj_arm_q <= !inj_i.tag;
      end else if (inj_fire) begin
        inj_arm_q <= 1'b0;
      end
      inj_done_q <= inj_fire;
    end
  end

  always_ff @(posedge clk_i) begin : p_inj_data
    if (inj_new && !inj_i.tag) begin
      inj_setway_q <= inj_i.at_setway;
      inj_addr_q   <= {inj_i.set[SetW-1:0], inj_i.way[WaySelW-1:0]};
      inj_word_q   <= inj_i.word[WordIdxW-1:0];
      inj_mask_q   <= inj_mask_d;
    end
  end

  assign inj_done_o = inj_done_q;

  // ---------------------------------------------------------------------------------------------
  // Port owner, registered: decided at S3 for the S4 cycle. The sweep (no operation in flight
  // meanwhile) is delayed by one cycle; a merge-buffer drain takes a cycle that no operation and
  // no sweep uses, the merge buffer choosing the entry and registering its index (drain_valid).
  // Timing: nx_rd_i comes last (after the tag compare and the S3 decision), so it enters each
  // term of the request, write enable and address at the last gate: the sweep never meets an
  // operation (a_access_in_sweep), so the address is nx_addr_i for an operation and otherwise
  // the sweep's or the drain's, selected from early signals.
  // ---------------------------------------------------------------------------------------------
  assign port_op = nx_rd_i || nx_fill_i;
  assign drain_plan = !port_op && !sweep_en_i;
  assign req_d = port_op || sweep_en_i || drain_next;
  assign we_d = nx_fill_i || sweep_en_i || (!nx_rd_i && drain_next);
  assign addr_d = port_op ? nx_addr_i : sweep_en_i ? sweep_addr_i : drain_next_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_port_ctrl
    if (!rst_ni) begin
      rd_q    <= 1'b0;
      fill_q  <= 1'b0;
      sweep_q <= 1'b0;
    end else begin
      rd_q    <= nx_rd_i;
      fill_q  <= nx_fill_i;
      sweep_q <= sweep_en_i;
    end
  end

  // Datapath copy of the access address; loads every cycle.
  always_ff @(posedge clk_i) begin : p_port_addr
    addr_q <= addr_d;
  end

  assign drain_o   = drain_valid;
  assign wr_plain  = sweep_q ? '0 : fill_q ? fill_line_i : drain_data;
  assign wr_poison = sweep_q ? '0 : fill_q ? fill_poison_i : drain_poison;

  for (genvar k = 0; k < WordsPerLine; k++) begin : gen_enc
    logic [EccW-1:0] ecc;
    logic [ CwW-1:0] flip;
    axl_secded_enc #(
        .DataW(64)
    ) u_enc (
        .data_i(wr_plain[64*k+:64]),
        .ecc_o (ecc)
    );
    assign flip = (inj_fire && (int'(inj_word_q) == k)) ? inj_mask_q : '0;
    assign wr_word[LineBits+EccW*k+:EccW] = ecc ^ (wr_poison[k] ? PoisonEcc : '0) ^ flip[64+:EccW];
    assign wr_word[64*k+:64] = wr_plain[64*k+:64] ^ flip[63:0];
  end

  // Request, write enable and address of the next cycle; write data of this cycle.
  axl_ram_1p #(
      .Width (RamW),
      .Depth (Words),
      .RegCtl(1'b1)
  ) u_ram (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .req_i      (req_d),
      .we_i       (we_d),
      .addr_i     (addr_d),
      .wdata_i    (wr_word),
      .rdata_o    (rd_word)
  );

  // ---------------------------------------------------------------------------------------------
  // S5: decode and forwarding
  // ---------------------------------------------------------------------------------------------
  logic [    LineBits-1:0]           corr_line;
  logic [WordsPerLine-1:0]           w_corr;
  logic [WordsPerLine-1:0]           w_uncorr;
  logic [WordsPerLine-1:0]           w_mark;  // stored with the poison mark
  logic [WordsPerLine-1:0][EccW-1:0] w_syn;
  logic [    WordIdxW-1:0]           corr_word;
  logic [    WordIdxW-1:0]           uncorr_word;
  logic                              corr_any;
  logic                              wmb_hit;
  logic [    LineBits-1:0]           wmb_line;
  logic [WordsPerLine-1:0]           wmb_poison;

  for (genvar k = 0; k < WordsPerLine; k++) begin : gen_dec
    axl_secded_dec #(
        .DataW(64)
    ) u_dec (
        .data_i      (rd_word[64*k+:64]),
        .ecc_i       (rd_word[LineBits+EccW*k+:EccW]),
        .data_o      (corr_line[64*k+:64]),
        .syndrome_o  (w_syn[k]),
        .err_corr_o  (w_corr[k]),
        .err_uncorr_o(w_uncorr[k])
    );
    assign w_mark[k] = (w_syn[k] == PoisonSyn);
  end

  // The record names the first uncorrectable word, else the first corrected one.
  axl_prio_enc #(
      .N(WordsPerLine)
  ) u_corr_enc (
      .in_i   (w_corr),
      .idx_o  (corr_word),
      .valid_o(corr_any)
  );

  axl_prio_enc #(
      .N(WordsPerLine)
  ) u_uncorr_enc (
      .in_i   (w_uncorr),
      .idx_o  (uncorr_word),
      .valid_o(arr_uncorr_o)
  );

  axl_bank_wmb #(
      .AddrW(AddrW),
      .Depth(WmbDepth)
  ) u_wmb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .lk_addr_i        (s5_addr_i),
      .lk_hit_o         (wmb_hit),
      .lk_data_o        (wmb_line),
      .lk_poison_o      (wmb_poison),
      .wr_i             (wmb_wr_i),
      .wr_word_i        (wmb_word_i),
      .wr_widx_i        (wmb_widx_i),
      .wr_addr_i        (wmb_addr_i),
      .wr_data_i        (wmb_data_i),
      .wr_poison_i      (wmb_poison_i),
      .drop_i           (wmb_drop_i),
      .drain_plan_i     (drain_plan),
      .drain_next_o     (drain_next),
      .drain_next_addr_o(drain_next_addr),
      .drain_valid_o    (drain_valid),
      .drain_data_o     (drain_data),
      .drain_poison_o   (drain_poison),
      .count_o          (wmb_count_o),
      .free_evt_o       (wmb_free_evt_o)
  );

  assign fwd_o          = wmb_hit;
  assign base_o         = wmb_hit ? wmb_line : corr_line;
  assign base_poison_o  = wmb_hit ? wmb_poison : w_uncorr;
  assign arr_uncorr_w_o = w_uncorr;
  assign arr_err_o      = corr_any || arr_uncorr_o;
  // A corrected word, or an uncorrectable word without the poison mark (a fresh double-bit
  // error, which one more upset could turn into a miscorrection), is worth rewriting.
  assign arr_fix_o      = corr_any || ((w_uncorr & ~w_mark) != '0);
  assign arr_word_o     = arr_uncorr_o ? uncorr_word : corr_word;
  always_comb begin : p_syn
    arr_syn_o = '0;
    arr_syn_o[EccW-1:0] = w_syn[arr_word_o];
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_ecc_w, EccW == 8, "the (72,64) code has eight check bits")
  `AXL_ELAB_CHECK(gen_chk_mark, (^PoisonEcc) && (32'(PoisonEcc[HamW-1:0]) > LastPos),
                  "poison mark: odd parity and a syndrome beyond the last codeword position")
  `AXL_ASSERT_NEVER(a_read_and_fill, nx_rd_i && nx_fill_i)
  `AXL_ASSERT_NEVER(a_access_in_sweep, (sweep_en_i || sweep_q) && (nx_rd_i || nx_fill_i))
  `AXL_ASSERT_ONEHOT0(a_port_owner, {rd_q, fill_q, sweep_q, drain_valid})
  // The request and write enable registered in the wrapper agree with this cycle's owner.
  `AXL_ASSERT(a_port_req, ##1 ($past(req_d) == (rd_q || fill_q || sweep_q || drain_valid)))
  `AXL_ASSERT(a_port_we, ##1 ($past(we_d) == (fill_q || sweep_q || drain_valid)))
  `AXL_ASSERT(a_port_addr, ##1 ($past(addr_d) == addr_q))
  `AXL_ASSERT(a_inj_write, inj_fire |-> $past(we_d) && !sweep_q)
  // A drain that carries the injection leaves the merge buffer: no line or word write keeps its
  // entry and no drop removes it in that cycle (the merge buffer's own write and drop selects,
  // which include the late fix write, against the registered conditions of drain_stays).
  `AXL_ASSERT_NEVER(
      a_inj_drain_leaves,
      inj_fire && drain_valid && ((u_wmb.drain_oh & (u_wmb.wr_oh | u_wmb.drop_oh)) != '0))
  `AXL_ASSERT_KNOWN(a_known_inj, {inj_arm_q, inj_done_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
