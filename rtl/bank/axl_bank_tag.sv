// Tag array of one bank with SECDED protection, and the tag compare of S3.
//
// One single-port RAM (axl_ram_1p) of Sets words; word bits [w*RamW +: RamW] hold way w's entry
// {valid, dirty, prefetched, part, tag} and its check bits. S1 reads the whole set. A tag write
// of one way at S4 writes the whole set word, built from the word of the operation's own read,
// which forwarding keeps current: the words in S2 and S3 take every newer write of their set.
// The write word is registered (write register, landing the cycle after S4); in the cycle it
// lands the RAM is not read (rd_blocked_o, a register): only a read of the landing set
// (rd_land_set_o) may be made, and it takes the landed word from the landed-word register at S2.
// The reset sweep writes one set word (every way invalid) per cycle through the same register.
// Latency: read at S1, RAM data at S2, registered; S3 decodes every way, rebuilds each line
// address from tag and set, and compares with the line of the operation in S3 (hit_o, one-hot).
// A way with an uncorrectable tag error is reported and neither hits nor counts as valid.
// The S3 view includes every write of S4 up to the cycle before; the write of the operation in
// S4 in the same cycle is the bank's set hazard.
// Injection: an armed tag injection flips codeword bits of the written way's entry in the next
// tag write (or the next write of its set and way) that leaves the way valid; inj_done_o pulses
// the cycle after.
`include "axl_assert.svh"

module axl_bank_tag #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned WayW = axl_pkg::cfg_way_w(Cfg),
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // S1 read
    input logic rd_en_i,  // read every way of rd_set_i
    input logic [SetW-1:0] rd_set_i,  // set
    output logic rd_blocked_o,  // the array is written in this cycle: no RAM read
    output logic [SetW-1:0] rd_land_set_o,  // set written in this cycle: may be read (forwarded)
    // S4 write and reset sweep
    input logic wr_en_i,  // write wr_entry_i (S4; lands the next cycle)
    input logic [WayW-1:0] wr_way_i,  // way
    input logic [SetW-1:0] wr_set_i,  // set: that of the S4 operation's own read
    input axl_bank_pkg::axl_bk_tag_t wr_entry_i,  // entry (line gives the tag)
    input logic sweep_en_i,  // write invalid into every way of sweep_set_i
    input logic [SetW-1:0] sweep_set_i,  // set being swept
    // Error injection (inj_i.valid: a command for this bank)
    // Only the tag fields and the low set and way bits of inj_i are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_inj_t inj_i,  // injection command
    /* verilator lint_on UNUSEDSIGNAL */
    output logic inj_done_o,  // tag injection performed
    // S3 lookup
    input logic [axl_pkg::LineAddrW-1:0] s3_line_i,  // line of the operation in S3
    output axl_bank_pkg::axl_bk_tag_t [Ways-1:0] s3_ent_o,  // decoded entries, valid masked
    output logic [Ways-1:0] s3_hit_o,  // way holds the line
    output logic [WayW-1:0] s3_hit_way_o,  // index of the hit way
    output logic s3_hit_any_o,  // a way hits
    output logic [Ways-1:0] s3_uncorr_o,  // double-bit error
    output logic s3_err_any_o,  // a way has a tag error
    output logic [WayW-1:0] s3_err_way_o,  // lowest way with an error
    output logic [7:0] s3_err_syn_o  // its syndrome
);

  import axl_pkg::*;

  localparam int unsigned Sets = cfg_sets(Cfg);
  localparam int unsigned SetLo = cfg_bank_sel_w(Cfg);
  localparam int unsigned TagW = cfg_tag_w(Cfg);
  localparam int unsigned EntW = 3 + PartW + TagW;  // valid, dirty, prefetched, part, tag
  localparam int unsigned EccW = secded_ecc_w(EntW);
  localparam int unsigned RamW = EntW + EccW;
  localparam int unsigned WordW = Ways * RamW;  // one set: every way
  localparam logic [LineAddrW-1:0] LoMask = LineAddrW'((64'(1) << SetLo) - 1);

  // Tag field of a line address: every bit but the set index.
  function automatic logic [TagW-1:0] tag_of(logic [LineAddrW-1:0] line);
    logic [LineAddrW-1:0] hi;
    hi = line >> (SetLo + SetW);
    return TagW'((hi << SetLo) | (line & LoMask));
  endfunction

  // Line address from tag and set.
  function automatic logic [LineAddrW-1:0] line_of(logic [TagW-1:0] tag, logic [SetW-1:0] set);
    logic [LineAddrW-1:0] t;
    t = LineAddrW'(tag);
    return ((t >> SetLo) << (SetLo + SetW)) | (LineAddrW'(set) << SetLo) | (t & LoMask);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Error injection: armed by a tag command, fired by the next matching tag write
  // ---------------------------------------------------------------------------------------------
  logic            inj_arm_q;
  logic            inj_setway_q;
  logic [SetW-1:0] inj_set_q;
  logic [WayW-1:0] inj_way_q;
  logic [RamW-1:0] inj_mask_q;
  logic [RamW-1:0] inj_mask_d;
  logic [RamW-1:0] inj_flip;
  logic            inj_fire;
  logic            inj_done_q;

  // Codeword bits to flip: bitpos, and bitpos + 1 (wrapping to bit 0) for a double error.
  always_comb begin : p_inj_mask
    for (int unsigned b = 0; b < RamW; b++) begin
      inj_mask_d[b] = (32'(inj_i.bitpos) == b) ||
                      (inj_i.dbl && ((32'(inj_i.bitpos) + 1 == b) ||
                                     ((32'(inj_i.bitpos) == RamW - 1) && (b == 0))));
    end
  end

  // Only a write that leaves a valid entry (an install, an update of a valid line, a clean, an
  // in-place correction of a valid entry) fires it: that entry stays until an operation that
  // looks the set up at S3 (and reports the error) changes it. A write that makes the way invalid
  // (an allocation's victim, whose install writes the way again without a lookup; an
  // invalidation) and the sweep leave the injection armed.
  assign inj_fire = inj_arm_q && wr_en_i && !sweep_en_i && wr_entry_i.valid &&
                    (!inj_setway_q || ((wr_set_i == inj_set_q) && (wr_way_i == inj_way_q)));
  assign inj_flip = inj_fire ? inj_mask_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_inj_ctrl
    if (!rst_ni) begin
      inj_arm_q  <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      // A new command replaces an armed one; a data command disarms the tag injection.
      if (inj_i.valid) begin
        inj_arm_q <= inj_i.tag;
      end else if (inj_fire) begin
        inj_arm_q <= 1'b0;
      end
      inj_done_q <= inj_fire;
    end
  end

  always_ff @(posedge clk_i) begin : p_inj_data
    if (inj_i.valid && inj_i.tag) begin
      inj_setway_q <= inj_i.at_setway;
      inj_set_q    <= inj_i.set[SetW-1:0];
      inj_way_q    <= inj_i.way[WayW-1:0];
      inj_mask_q   <= inj_mask_d;
    end
  end

  assign inj_done_o = inj_done_q;

  // ---------------------------------------------------------------------------------------------
  // Set words in flight. The pipeline never stalls: the operation in S2 is the one that read at
  // S1 a cycle earlier, and so on, so each stage's word and set follow its operation.
  // ram_rd: the S1 read was made at the RAM (no write landing). lnd_rd: the S1 read was made in a
  // cycle in which a write landed; it is a read of the landed word if its set is the landing set
  // (lnd_hit at S2). rd_done: the read was made, at the RAM or from the landed word.
  // ---------------------------------------------------------------------------------------------
  logic [WordW-1:0] rd_word;  // RAM data, valid at S2
  logic [SetW-1:0] s2_set_q;
  logic [SetW-1:0] s3_set_q;
  logic [SetW-1:0] s4_set_q;
  logic s2_ram_rd_q;
  logic s2_lnd_rd_q;
  logic s2_lnd_hit;
  logic s2_rd_done;
  logic s3_rd_done_q;
  logic s4_rd_done_q;
  logic [WordW-1:0] s2_word;  // the S2 operation's word as read (RAM, or the landed word)
  // Landed-word register: the word that landed in the previous cycle and its set.
  logic [SetW-1:0] lnd_set_q;
  logic [WordW-1:0] lnd_word_q;
  logic [WordW-1:0] s3_word_q;  // current word of the S3 operation's set
  logic [WordW-1:0] s4_word_q;  // current word of the S4 operation's set
  logic [WordW-1:0] s3_word_d;
  logic [WordW-1:0] s4_word_d;
  // Write register: the word written by S4 (or the sweep) in the previous cycle, which lands in
  // the array in this cycle.
  logic wr_valid_q;
  logic [SetW-1:0] wr_set_q;
  logic [WordW-1:0] wr_word_q;
  logic wr_valid_d;
  logic [SetW-1:0] wr_set_d;
  logic [WordW-1:0] wr_word_d;
  logic rd_do;

  // The RAM read yields to a landing write. In that cycle the front issues an operation that
  // needs its read only if its set is the landing set (rd_land_set_o, a register, like
  // rd_blocked_o); the word that lands is the set's content after every older write, so that
  // operation takes it from the landed-word register instead of the RAM.
  assign rd_do = rd_en_i && !wr_valid_q;
  assign rd_blocked_o = wr_valid_q;
  assign rd_land_set_o = wr_set_q;

  // Registered sets only: the compare runs beside the RAM access and selects no data.
  assign s2_lnd_hit = s2_lnd_rd_q && (lnd_set_q == s2_set_q);
  assign s2_rd_done = s2_ram_rd_q || s2_lnd_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rd_done
    if (!rst_ni) begin
      s2_ram_rd_q  <= 1'b0;
      s2_lnd_rd_q  <= 1'b0;
      s3_rd_done_q <= 1'b0;
      s4_rd_done_q <= 1'b0;
    end else begin
      s2_ram_rd_q  <= rd_do;
      s2_lnd_rd_q  <= rd_en_i && wr_valid_q;
      s3_rd_done_q <= s2_rd_done;
      s4_rd_done_q <= s3_rd_done_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_lnd_word
    if (wr_valid_q) begin
      lnd_set_q  <= wr_set_q;
      lnd_word_q <= wr_word_q;
    end
  end

  // Datapath: shifts every cycle with the pipeline; a bubble carries a word no one reads.
  always_ff @(posedge clk_i) begin : p_set_pipe
    s2_set_q <= rd_set_i;
    s3_set_q <= s2_set_q;
    s4_set_q <= s3_set_q;
  end

  // Forwarding. A RAM read at S1 in cycle t sees every write landed before t (no write lands at
  // t); a read of the landed word at t sees the write landing at t, which was built from the
  // set's content after every older write. Either misses the writes of the operations in S4 at
  // t, t+1 and t+2: the first lands at t+1 (the write register while this operation is in S2),
  // the second is this cycle's write while it is in S2, the third this cycle's write while it
  // is in S3. The newest matching write wins. The landed-word select is driven by a flag
  // register; the word of an operation that needs no read is not used.
  assign s2_word = s2_lnd_rd_q ? lnd_word_q : rd_word;

  always_comb begin : p_fwd
    s3_word_d = s2_word;
    if (wr_valid_q && (wr_set_q == s2_set_q)) s3_word_d = wr_word_q;
    if (wr_valid_d && (wr_set_d == s2_set_q)) s3_word_d = wr_word_d;
    s4_word_d = s3_word_q;
    if (wr_valid_d && (wr_set_d == s3_set_q)) s4_word_d = wr_word_d;
  end

  always_ff @(posedge clk_i) begin : p_word_pipe
    s3_word_q <= s3_word_d;
    s4_word_q <= s4_word_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Write word: the S4 operation's current set word with its way's entry replaced (the other
  // ways keep their raw codewords, so that a stored error stays as it is), or the sweep's word
  // ---------------------------------------------------------------------------------------------
  logic [EntW-1:0] wr_bits;
  logic [EccW-1:0] wr_ecc;
  logic [RamW-1:0] wr_ent_word;

  assign wr_bits = {
    wr_entry_i.valid,
    wr_entry_i.dirty,
    wr_entry_i.prefetched,
    wr_entry_i.part,
    tag_of(wr_entry_i.line)
  };

  axl_secded_enc #(
      .DataW(EntW)
  ) u_enc (
      .data_i(wr_bits),
      .ecc_o (wr_ecc)
  );

  assign wr_ent_word = {wr_ecc, wr_bits} ^ inj_flip;

  // An all-zero entry with its all-zero check bits is the invalid entry.
  always_comb begin : p_wr_word
    wr_valid_d = sweep_en_i || wr_en_i;
    wr_set_d   = sweep_en_i ? sweep_set_i : wr_set_i;
    wr_word_d  = '0;
    if (!sweep_en_i) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        wr_word_d[w*RamW+:RamW] = (wr_way_i == WayW'(w)) ? wr_ent_word : s4_word_q[w*RamW+:RamW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wr_ctrl
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_wr_data
    if (wr_valid_d) begin
      wr_set_q  <= wr_set_d;
      wr_word_q <= wr_word_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Array: address, enable, write enable and write data of a landing write come from registers
  // ---------------------------------------------------------------------------------------------
  axl_ram_1p #(
      .Width(WordW),
      .Depth(Sets)
  ) u_ram (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .req_i      (wr_valid_q || rd_do),
      .we_i       (wr_valid_q),
      .addr_i     (wr_valid_q ? wr_set_q : rd_set_i),
      .wdata_i    (wr_word_q),
      .rdata_o    (rd_word)
  );

  // ---------------------------------------------------------------------------------------------
  // S3: decode, rebuild, compare
  // ---------------------------------------------------------------------------------------------
  logic [Ways-1:0][EntW-1:0] dec_bits;
  logic [Ways-1:0][EccW-1:0] dec_syn;
  logic [SetW-1:0]           s3_set;
  logic [Ways-1:0]           s3_corr;  // way has a corrected error
  logic [Ways-1:0]           err_any;  // way has a corrected or uncorrectable error

  assign s3_set = s3_line_i[SetLo+:SetW];

  for (genvar w = 0; w < Ways; w++) begin : gen_dec
    axl_secded_dec #(
        .DataW(EntW)
    ) u_dec (
        .data_i      (s3_word_q[w*RamW+:EntW]),
        .ecc_i       (s3_word_q[w*RamW+EntW+:EccW]),
        .data_o      (dec_bits[w]),
        .syndrome_o  (dec_syn[w]),
        .err_corr_o  (s3_corr[w]),
        .err_uncorr_o(s3_uncorr_o[w])
    );

    always_comb begin : p_entry
      s3_ent_o[w].valid      = dec_bits[w][EntW-1] && !s3_uncorr_o[w];
      s3_ent_o[w].dirty      = dec_bits[w][EntW-2];
      s3_ent_o[w].prefetched = dec_bits[w][EntW-3];
      s3_ent_o[w].part       = dec_bits[w][TagW+:PartW];
      s3_ent_o[w].line       = line_of(dec_bits[w][TagW-1:0], s3_set);
    end

    assign s3_hit_o[w] = s3_ent_o[w].valid && (dec_bits[w][TagW-1:0] == tag_of(s3_line_i));
  end

  axl_prio_enc #(
      .N(Ways)
  ) u_hit_enc (
      .in_i   (s3_hit_o),
      .idx_o  (s3_hit_way_o),
      .valid_o(s3_hit_any_o)
  );

  assign err_any = s3_corr | s3_uncorr_o;

  axl_prio_enc #(
      .N(Ways)
  ) u_err_enc (
      .in_i   (err_any),
      .idx_o  (s3_err_way_o),
      .valid_o(s3_err_any_o)
  );

  always_comb begin : p_err_syn
    s3_err_syn_o = '0;
    s3_err_syn_o[EccW-1:0] = dec_syn[s3_err_way_o];
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_ecc, EccW <= 8, "tag syndrome must fit the error record")
  `AXL_ASSERT_NEVER(a_sweep_and_write, sweep_en_i && wr_en_i)
  // The injected codeword is a valid entry, written by S4 and never by the sweep.
  `AXL_ASSERT(a_inj_valid_entry, inj_fire |-> wr_en_i && wr_entry_i.valid && !sweep_en_i)
  `AXL_ASSERT_KNOWN(a_known_inj, {inj_arm_q, inj_done_o})
  // A tag write is built from the word of the S4 operation's own read, of the set it writes.
  `AXL_ASSERT(a_wr_own_read, wr_en_i |-> s4_rd_done_q && (wr_set_i == s4_set_q))
  `AXL_ASSERT_KNOWN(a_known_wr, {wr_valid_q, rd_blocked_o})

`ifndef AXL_ASSERT_OFF
  // Forwarding check: the word that an S4 write modifies equals the set's content in the array
  // (after the write landing in this cycle), from a shadow of every landing write. A change of
  // the array from outside (a testbench's bit flip, seen as a read that differs from the
  // shadow) marks the set, which is not checked until the next write of it lands.
  logic [WordW-1:0] chk_shadow_q[Sets];
  logic [Sets-1:0] chk_known_q;
  logic [Sets-1:0] chk_ext_q;
  logic [WordW-1:0] chk_cur;
  logic chk_on;
  logic chk_lnd_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_flags
    if (!rst_ni) begin
      chk_known_q <= '0;
      chk_ext_q   <= '0;
    end else begin
      if (s2_ram_rd_q && chk_known_q[s2_set_q] && (rd_word != chk_shadow_q[s2_set_q])) begin
        chk_ext_q[s2_set_q] <= 1'b1;
      end
      if (wr_valid_q) begin
        chk_known_q[wr_set_q] <= 1'b1;
        chk_ext_q[wr_set_q]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_chk_shadow
    if (s2_ram_rd_q && chk_known_q[s2_set_q]) chk_shadow_q[s2_set_q] <= rd_word;
    if (wr_valid_q) chk_shadow_q[wr_set_q] <= wr_word_q;
  end

  assign chk_cur = (wr_valid_q && (wr_set_q == s4_set_q)) ? wr_word_q : chk_shadow_q[s4_set_q];
  assign chk_on = wr_en_i && chk_known_q[s4_set_q] && !chk_ext_q[s4_set_q];
  assign chk_lnd_on = s2_lnd_hit && chk_known_q[s2_set_q] && !chk_ext_q[s2_set_q];
`endif
  `AXL_ASSERT(a_wr_word_current, chk_on |-> (s4_word_q == chk_cur))
  // A read of the landed word gets the array content of its set, as a RAM read would have in
  // the cycle after the write landed.
  `AXL_ASSERT(a_lnd_word_current, chk_lnd_on |-> (lnd_word_q == chk_shadow_q[s2_set_q]))
  // The landed-word register is loaded by every landing write: a read of it in the cycle after
  // a landing finds that write's set.
  `AXL_ASSERT(a_lnd_set, s2_lnd_rd_q |-> (lnd_set_q == $past(wr_set_q)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
