// Prefetcher event intake: one training event per cycle out of the events of every bank.
//
// Each bank's event (no backpressure) enters a two-entry fall-through FIFO when the prefetcher
// is enabled, its hint is not AXL_PF_NONE, its partition is enabled and its kind is not
// reserved; an event that finds its FIFO full is dropped and flagged on drop_o. A round-robin
// arbiter over the FIFO heads loads the output register, which splits the line into page and
// offset; there is no arithmetic on the page here, since the path starts at the unit's input
// ports. Latency: an event is in out_o the cycle after it arrives when its FIFO is empty and the
// output register is free. Handshake: out_valid_o/out_ready_i, valid/ready; out_valid_o comes
// from a flop. en_i low flushes the FIFOs and the register.
`include "axl_assert.svh"

module axl_pf_evt #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumBanks = Cfg.NumBanks  // banks
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, low
    input logic test_mode_i,  // scan test mode
    input logic en_i,  // prefetcher enabled
    input logic [axl_pkg::MaxParts-1:0] part_en_i,  // partitions that train
    // Events from the banks
    input logic [NumBanks-1:0] evt_valid_i,  // event strobe per bank
    input axl_pkg::axl_pf_event_t [NumBanks-1:0] evt_i,  // event per bank
    output logic [NumBanks-1:0] drop_o,  // event dropped, FIFO full
    // Event toward the match stage
    output logic out_valid_o,  // event valid
    input logic out_ready_i,  // match stage takes it
    output axl_pf_pkg::axl_pf_evt_t out_o  // event
);

  import axl_pkg::*;
  import axl_pf_pkg::*;

  localparam int unsigned EvtW = $bits(axl_pf_event_t);
  localparam int unsigned BankIdxW = idx_w(NumBanks);

  // ---------------------------------------------------------------------------------------------
  // Filter and per-bank FIFOs
  // ---------------------------------------------------------------------------------------------
  logic          [NumBanks-1:0] keep;  // event trains the prefetcher
  logic          [NumBanks-1:0] fifo_in_ready;
  logic          [NumBanks-1:0] fifo_out_valid;
  logic          [NumBanks-1:0] fifo_pop;
  axl_pf_event_t [NumBanks-1:0] fifo_out;

  for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
    assign keep[k] = en_i && evt_valid_i[k] && (evt_i[k].pf_hint != AXL_PF_NONE) &&
        (evt_i[k].kind != AXL_PFE_RSVD) && part_en_i[evt_i[k].part];
    assign drop_o[k] = keep[k] && !fifo_in_ready[k];

    logic [$clog2(EvtFifoDepth+1)-1:0] count;  // occupancy, read by an assertion only

    axl_fifo #(
        .Width      (EvtW),
        .Depth      (EvtFifoDepth),
        .FallThrough(1'b1)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .test_mode_i(test_mode_i),
        .flush_i    (!en_i),
        .in_valid_i (keep[k]),
        .in_ready_o (fifo_in_ready[k]),
        .in_data_i  (evt_i[k]),
        .out_valid_o(fifo_out_valid[k]),
        .out_ready_i(fifo_pop[k]),
        .out_data_o (fifo_out[k]),
        .count_o    (count)
    );

    // The assertion macros sample the asynchronous reset synchronously in "disable iff".
    /* verilator lint_off SYNCASYNCNET */
    `AXL_ASSERT(a_drop_full, drop_o[k] |-> (32'(count) == EvtFifoDepth))
    /* verilator lint_on SYNCASYNCNET */
  end

  // ---------------------------------------------------------------------------------------------
  // Arbitration and output register
  // ---------------------------------------------------------------------------------------------
  logic          [NumBanks-1:0] gnt;
  logic          [BankIdxW-1:0] gnt_idx;
  logic                         gnt_valid;
  logic                         load;  // output register takes the granted head
  logic                         out_valid_d;
  logic                         out_valid_q;
  axl_pf_event_t                sel;
  axl_pf_evt_t                  out_d;
  axl_pf_evt_t                  out_q;

  axl_rr_arb #(
      .N(NumBanks)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fifo_out_valid),
      .advance_i  (load),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  assign load     = en_i && gnt_valid && (!out_valid_q || out_ready_i);
  assign fifo_pop = load ? gnt : '0;
  assign sel      = fifo_out[gnt_idx];

  always_comb begin : p_out_d
    out_d.kind = sel.kind;
    out_d.page = sel.line[LineAddrW-1:PageOffW];
    out_d.off  = sel.line[PageOffW-1:0];
    out_d.part = sel.part;
    out_d.hint = (sel.pf_hint == AXL_PF_AGGRESSIVE) ? AXL_PF_AGGRESSIVE : AXL_PF_NORMAL;
  end

  always_comb begin : p_out_valid
    out_valid_d = out_valid_q;
    if (!en_i) begin
      out_valid_d = 1'b0;
    end else if (load) begin
      out_valid_d = 1'b1;
    end else if (out_ready_i) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_data
    if (load) out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= MaxBanks),
                  "NumBanks must be 1 to 4")
  `AXL_ELAB_CHECK(gen_chk_page, PageLines * LineBytes == PageBytes,
                  "the page must hold a whole number of lines")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt)
  // Output handshake stability, except when the prefetcher is switched off.
  `AXL_ASSERT(a_out_stable,
              out_valid_o && !out_ready_i && en_i |=> !en_i || (out_valid_o && $stable(out_o)))
  `AXL_ASSERT_KNOWN(a_known_valid, out_valid_o)
  `AXL_ASSERT_KNOWN(a_known_drop, drop_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
