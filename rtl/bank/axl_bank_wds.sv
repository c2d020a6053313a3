// Write data store of one bank: the write data, byte strobes and compare value of every accepted
// request that carries data (WRITE, ATOMIC, SPM_WRITE), in one two-port RAM of Depth words, so
// that the request records of the window, the pipeline and the wait table carry only the index.
//
// Allocation: alloc_idx_o is the lowest free entry (free-entry flops and a priority encoder);
// alloc_i takes it and writes alloc_data_i into the RAM at the same edge. Read: rd_i with the
// index of the request in S3; the word is on rd_data_o in the next cycle (S4) and holds until
// the next read. s5_load_i (the S4 request committed with data) loads that word into the S5 data
// register (s5_data_o in the S5 cycle). free_i returns an entry when its request leaves S5.
// Sizing (doc/bank.rst, "Write data store"): Depth entries never run out while the window has
// room, so alloc_i never finds the store empty (asserted).
// Latency: rd_data_o one cycle after rd_i; s5_data_o one cycle after s5_load_i. A freed entry
// can be taken again in the next cycle. No handshake: alloc, read and free are strobes.
`include "axl_assert.svh"

module axl_bank_wds #(
    parameter int unsigned Depth = 14,  // entries, at most 2^WdsIdxW
    localparam int unsigned IdxW = axl_pkg::idx_w(Depth)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // Allocation (request accepted on req_i)
    output logic [axl_bank_pkg::WdsIdxW-1:0] alloc_idx_o,  // lowest free entry
    input logic alloc_i,  // take it, write the word
    input axl_bank_pkg::axl_bk_wd_t alloc_data_i,  // the request's data
    // Read at S3, word at S4
    input logic rd_i,  // read this cycle
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_bank_pkg::WdsIdxW-1:0] rd_idx_i,  // entry of the S3 request
    /* verilator lint_on UNUSEDSIGNAL */
    output axl_bank_pkg::axl_bk_wd_t rd_data_o,  // word read, in S4
    // S5 data register
    input logic s5_load_i,  // load rd_data_o
    output axl_bank_pkg::axl_bk_wd_t s5_data_o,  // word of the S5 request
    // Release (request leaves S5)
    input logic free_i,  // return an entry
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_bank_pkg::WdsIdxW-1:0] free_idx_i,  // that entry
    /* verilator lint_on UNUSEDSIGNAL */
    // Status
    output logic empty_o  // no entry taken
);

  import axl_bank_pkg::*;

  localparam int unsigned WordW = $bits(axl_bk_wd_t);

  logic [Depth-1:0] free_q;
  logic [Depth-1:0] free_d;
  logic [ IdxW-1:0] free_idx;
  logic             free_any;
  logic [Depth-1:0] take_oh;
  logic [Depth-1:0] ret_oh;

  axl_prio_enc #(
      .N(Depth)
  ) u_free_enc (
      .in_i   (free_q),
      .idx_o  (free_idx),
      .valid_o(free_any)
  );

  always_comb begin : p_alloc_idx
    alloc_idx_o = '0;
    alloc_idx_o[IdxW-1:0] = free_idx;
  end

  always_comb begin : p_free_next
    for (int unsigned e = 0; e < Depth; e++) begin
      take_oh[e] = alloc_i && (free_idx == IdxW'(e));
      ret_oh[e]  = free_i && (free_idx_i[IdxW-1:0] == IdxW'(e));
    end
    free_d = (free_q & ~take_oh) | ret_oh;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_free
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // The word of an entry is written at its allocation and read while the entry is taken, never
  // in the cycle of its write (the request reaches S3 two cycles after its acceptance at the
  // earliest), so the RAM's read-during-write behaviour does not matter.
  axl_ram_2p #(
      .Width      (WordW),
      .Depth      (Depth),
      .FlopMaxBits(0)
  ) u_ram (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .we_i       (alloc_i),
      .waddr_i    (free_idx),
      .wdata_i    (alloc_data_i),
      .re_i       (rd_i),
      .raddr_i    (rd_idx_i[IdxW-1:0]),
      .rdata_o    (rd_data_o)
  );

  // S5 data register: one clock gate for the whole word.
  axl_cg_reg #(
      .Width(WordW)
  ) u_s5 (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (s5_load_i),
      .d_i        (rd_data_o),
      .q_o        (s5_data_o)
  );

  assign empty_o = (free_q == '1);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_depth, (Depth >= 2) && (Depth <= (1 << WdsIdxW)),
                  "write data store depth")
  // The store is sized so that a request with data always finds a free entry.
  `AXL_ASSERT_NEVER(a_alloc_empty, alloc_i && !free_any)
  // Only a taken entry is freed or read.
  `AXL_ASSERT(a_free_held, free_i |-> !free_q[free_idx_i[IdxW-1:0]] && (32'(free_idx_i) < Depth))
  `AXL_ASSERT(a_read_held, rd_i |-> !free_q[rd_idx_i[IdxW-1:0]] && (32'(rd_idx_i) < Depth))
  `AXL_ASSERT_KNOWN(a_known, {alloc_i, rd_i, s5_load_i, free_i, free_q})
  /* verilator lint_on SYNCASYNCNET */

endmodule
