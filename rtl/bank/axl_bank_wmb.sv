// Write merge buffer of one bank: merged lines waiting to be written into the data array.
//
// Depth entries of {set, way, poison, line}; poison has one flag per 64-bit word (the word is
// uncorrectable and is stored poisoned when the entry drains). At most one entry per {set, way}.
// Lookup (forwarding, combinational) and drop (an evicted or invalidated line) are at the S5
// address (lk_addr_i); one write per cycle at wr_addr_i goes into the matching entry, else a free
// one (the bank reserves one at S3): a line at S5 (a merged write, an atomic's line, a corrected
// line), or with wr_word_i one 64-bit word (an atomic's result at S6, word wr_widx_i of
// wr_data_i) into the entry that holds its line, which keeps its other words and poison flags.
// Each word of an entry is its own clock-gated group. A write and a drop in one cycle name
// different entries. Drain: when the bank plans a free data-array cycle for the next cycle
// (drain_plan_i, decided at S3), the lowest entry that stays valid into that cycle (neither
// drained nor dropped now) is drained in it: its index and drain_valid_o are registered, its
// {set, way} is given the cycle before (drain_next_addr_o, for the bank's address register),
// drain_data_o is the entry's content in the drain cycle. A drain and a write of the same entry
// in one cycle keep the entry, holding the written data.
// Latency: a write is visible to lookups in the next cycle; a drain is planned a cycle ahead.
// No handshake.
`include "axl_assert.svh"

module axl_bank_wmb #(
    parameter int unsigned AddrW = 12,  // {set, way} width
    parameter int unsigned Depth = axl_bank_pkg::MaxWmb,  // entries (axl_bank_pkg::wmb_depth)
    localparam int unsigned CntW = $clog2(Depth + 1)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // S5 access
    input logic [AddrW-1:0] lk_addr_i,  // {set, way} of the op in S5
    output logic lk_hit_o,  // an entry holds the line
    output logic [axl_pkg::LineBits-1:0] lk_data_o,  // its data
    output logic [axl_pkg::WordsPerLine-1:0] lk_poison_o,  // its poisoned words
    input logic wr_i,  // store wr_data_i for wr_addr_i
    input logic wr_word_i,  // only word wr_widx_i of it
    input logic [axl_bank_pkg::LineWordW-1:0] wr_widx_i,  // that word
    input logic [AddrW-1:0] wr_addr_i,  // {set, way} of the write
    input logic [axl_pkg::LineBits-1:0] wr_data_i,  // merged line
    input logic [axl_pkg::WordsPerLine-1:0] wr_poison_i,  // uncorrectable words of the line
    input logic drop_i,  // forget the entry of lk_addr_i
    // S4 drain
    input logic drain_plan_i,  // the array is free next cycle
    output logic drain_next_o,  // an entry can drain next cycle
    output logic [AddrW-1:0] drain_next_addr_o,  // {set, way} to drain next
    output logic drain_valid_o,  // an entry drains now (flop)
    output logic [axl_pkg::LineBits-1:0] drain_data_o,  // its line
    output logic [axl_pkg::WordsPerLine-1:0] drain_poison_o,  // its poisoned words
    // Status
    output logic [CntW-1:0] count_o,  // entries held
    output logic free_evt_o  // an entry was freed
);

  import axl_pkg::*;
  import axl_bank_pkg::LineWordW;

  localparam int unsigned IdxW = idx_w(Depth);

  logic [Depth-1:0] valid_q, valid_d;
  localparam int unsigned WordW = 64;  // merge-buffer word: one ECC word of the line

  // Entry payload: the address and poison flags as one clock-gated register group per entry,
  // loaded by a line write; the data as one group per word, loaded by a line write or a word
  // write of that word.
  typedef struct packed {
    logic [AddrW-1:0]        addr;
    logic [WordsPerLine-1:0] poison;
  } entry_t;

  entry_t [Depth-1:0]                   ent_q;
  entry_t                               ent_in;
  logic   [Depth-1:0]                   line_oh;  // line write of the entry
  logic   [Depth-1:0][WordsPerLine-1:0] word_en;  // words of the entry loaded
  logic   [Depth-1:0][       AddrW-1:0] addr_q;
  logic   [Depth-1:0][WordsPerLine-1:0] poison_q;
  logic   [Depth-1:0][    LineBits-1:0] data_q;

  logic   [Depth-1:0]                   hit;
  logic   [ IdxW-1:0]                   hit_idx;
  logic   [Depth-1:0]                   wr_hit;
  logic   [ IdxW-1:0]                   wr_hit_idx;
  logic                                 wr_hit_any;
  logic   [ IdxW-1:0]                   free_idx;
  logic                                 free_any;
  logic   [ IdxW-1:0]                   drain_idx;
  logic   [Depth-1:0]                   stay;  // valid into the next cycle
  logic                                 stay_any;
  logic                                 drain_q;
  logic   [ IdxW-1:0]                   drain_idx_q;
  logic   [Depth-1:0]                   wr_oh;
  logic   [Depth-1:0]                   drain_oh;
  logic   [Depth-1:0]                   drop_oh;

  always_comb begin : p_hit
    for (int unsigned e = 0; e < Depth; e++) begin
      hit[e]    = valid_q[e] && (addr_q[e] == lk_addr_i);
      wr_hit[e] = valid_q[e] && (addr_q[e] == wr_addr_i);
    end
  end

  axl_prio_enc #(
      .N(Depth)
  ) u_wr_hit_enc (
      .in_i   (wr_hit),
      .idx_o  (wr_hit_idx),
      .valid_o(wr_hit_any)
  );

  axl_prio_enc #(
      .N(Depth)
  ) u_hit_enc (
      .in_i   (hit),
      .idx_o  (hit_idx),
      .valid_o(lk_hit_o)
  );

  axl_prio_enc #(
      .N(Depth)
  ) u_free_enc (
      .in_i   (~valid_q),
      .idx_o  (free_idx),
      .valid_o(free_any)
  );

  // The entry to drain next cycle: valid now and neither drained nor dropped in this cycle (an
  // entry written in this cycle, new or not, keeps its {set, way}).
  assign stay = valid_q & ~drain_oh & ~drop_oh;

  axl_prio_enc #(
      .N(Depth)
  ) u_drain_enc (
      .in_i   (stay),
      .idx_o  (drain_idx),
      .valid_o(stay_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_drain_ctrl
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= drain_plan_i && stay_any;
    end
  end

  always_ff @(posedge clk_i) begin : p_drain_data
    if (drain_plan_i && stay_any) begin
      drain_idx_q <= drain_idx;
    end
  end

  assign lk_data_o         = data_q[hit_idx];
  assign lk_poison_o       = poison_q[hit_idx];
  assign drain_next_o      = stay_any;
  assign drain_next_addr_o = addr_q[drain_idx];
  assign drain_valid_o     = drain_q;
  assign drain_data_o      = data_q[drain_idx_q];
  assign drain_poison_o    = poison_q[drain_idx_q];

  always_comb begin : p_onehot
    for (int unsigned e = 0; e < Depth; e++) begin
      wr_oh[e]    = wr_i && (wr_hit_any ? (wr_hit_idx == IdxW'(e)) : (free_idx == IdxW'(e)));
      drain_oh[e] = drain_q && (drain_idx_q == IdxW'(e));
      drop_oh[e]  = drop_i && hit[e];
    end
  end

  assign valid_d = (valid_q & ~drain_oh & ~drop_oh) | wr_oh;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  assign ent_in.addr   = wr_addr_i;
  assign ent_in.poison = wr_poison_i;

  always_comb begin : p_word_en
    for (int unsigned e = 0; e < Depth; e++) begin
      line_oh[e] = wr_oh[e] && !wr_word_i;
      for (int unsigned w = 0; w < WordsPerLine; w++) begin
        word_en[e][w] = wr_oh[e] && (!wr_word_i || (wr_widx_i == LineWordW'(w)));
      end
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    axl_cg_reg #(
        .Width($bits(entry_t))
    ) u_entry (
        .clk_i(clk_i),
        .test_mode_i(test_mode_i),
        .en_i(line_oh[e]),
        .d_i(ent_in),
        .q_o(ent_q[e])
    );

    for (genvar w = 0; w < WordsPerLine; w++) begin : gen_word
      axl_cg_reg #(
          .Width(WordW)
      ) u_word (
          .clk_i(clk_i),
          .test_mode_i(test_mode_i),
          .en_i(word_en[e][w]),
          .d_i(wr_data_i[w*WordW+:WordW]),
          .q_o(data_q[e][w*WordW+:WordW])
      );
    end

    assign addr_q[e]   = ent_q[e].addr;
    assign poison_q[e] = ent_q[e].poison;
  end

  always_comb begin : p_count
    count_o = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      count_o = count_o + CntW'(valid_q[e]);
    end
  end

  assign free_evt_o = |((drain_oh | drop_oh) & ~wr_oh);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 2, "Depth: 2 or more")
  `AXL_ASSERT_ONEHOT0(a_unique_addr, hit)
  `AXL_ASSERT_ONEHOT0(a_unique_wr_addr, wr_hit)
  `AXL_ASSERT_NEVER(a_write_full, wr_i && !wr_hit_any && !free_any)
  // A word write goes into the entry that holds its line (written by the atomic's S5).
  `AXL_ASSERT_NEVER(a_word_held, wr_i && wr_word_i && !wr_hit_any)
  `AXL_ASSERT_NEVER(a_write_and_drop, wr_i && drop_i && (wr_addr_i == lk_addr_i))
  `AXL_ASSERT_KNOWN(a_known, {valid_q, drain_valid_o})
  // The planned entry is still held in its drain cycle, under the address given when planned.
`ifndef AXL_ASSERT_OFF
  logic [AddrW-1:0] chk_addr_q;
  always_ff @(posedge clk_i) begin : p_chk_addr
    if (drain_plan_i && stay_any) chk_addr_q <= addr_q[drain_idx];
  end
`endif
  `AXL_ASSERT(a_drain_held, drain_q |-> valid_q[drain_idx_q] && (addr_q[drain_idx_q] == chk_addr_q))
  /* verilator lint_on SYNCASYNCNET */

endmodule
