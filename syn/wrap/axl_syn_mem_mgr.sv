// Synthesis top of one memory-side manager (axl_mem_mgr) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the manager
// is passed through unchanged. No logic of its own: latency and handshakes are those of
// axl_mem_mgr.
`include "axl_assert.svh"

module axl_syn_mem_mgr #(
    parameter int unsigned NumPorts = 4,  // AXI4 subordinate ports
    parameter int unsigned PortDataW = 128,  // subordinate data width
    parameter int unsigned NumMemPorts = 2,  // AXI4 manager ports
    parameter int unsigned MemDataW = 128,  // manager data width
    parameter int unsigned CacheBytes = 1048576,  // capacity
    parameter int unsigned NumBanks = 4,  // banks
    parameter int unsigned NumWays = 16,  // ways
    parameter int unsigned NumMshr = 16,  // MSHRs per bank
    parameter int unsigned NumWb = 8,  // write-back buffer entries per bank
    parameter int unsigned NumStreams = 16,  // prefetch streams
    parameter int unsigned PfBudget = 64,  // prefetch line budget
    parameter int unsigned NumParts = 8,  // partitions
    localparam axl_pkg::axl_cfg_t Cfg = axl_pkg::cfg_build(
        NumPorts,
        PortDataW,
        NumMemPorts,
        MemDataW,
        CacheBytes,
        NumBanks,
        NumWays,
        NumMshr,
        NumWb,
        NumStreams,
        PfBudget,
        NumParts
    ),
    parameter int unsigned MemIdx = 0,  // manager port index
    localparam int unsigned NumLocal = axl_mem_pkg::mem_local_banks(
        NumBanks, NumMemPorts
    )  // served banks
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    input axl_pkg::axl_csr_t csr_i,  // register values (write-back QoS and protection)
    // Refill requests from the served banks
    input logic [NumLocal-1:0] refill_valid_i,  // refill request
    output logic [NumLocal-1:0] refill_ready_o,  // refill accepted
    input axl_pkg::axl_refill_req_t [NumLocal-1:0] refill_i,  // line, MSHR
    // Fills to the served banks
    output logic [NumLocal-1:0] fill_beat_valid_o,  // refill beat valid (no ready)
    output axl_pkg::axl_fill_beat_t [NumLocal-1:0] fill_beat_o,  // MSHR, position, data, resp
    // Write-backs from the served banks
    input logic [NumLocal-1:0] wb_valid_i,  // write-back
    output logic [NumLocal-1:0] wb_ready_o,  // accepted
    input axl_pkg::axl_wb_req_t [NumLocal-1:0] wb_i,  // line, data, strb
    // Write-back acknowledgements to the served banks (always accepted)
    output logic [NumLocal-1:0] wb_ack_valid_o,  // acknowledgement
    output axl_pkg::axl_wb_ack_t [NumLocal-1:0] wb_ack_o,  // index, response
    // AXI4 manager port: write address
    output logic aw_valid_o,  // AW valid
    input logic aw_ready_i,  // AW ready
    output axl_pkg::axl_ax_t aw_o,  // AW payload
    // AXI4 manager port: write data
    output logic w_valid_o,  // W valid
    input logic w_ready_i,  // W ready
    output logic [MemDataW-1:0] w_data_o,  // W data
    output logic [MemDataW/8-1:0] w_strb_o,  // W strobes
    output logic [MemDataW/64-1:0] w_poison_o,  // W poison (WUSER)
    output logic w_last_o,  // W last
    // AXI4 manager port: write response
    input logic b_valid_i,  // B valid
    output logic b_ready_o,  // B ready
    input axl_pkg::axl_b_t b_i,  // B ID, response
    // AXI4 manager port: read address
    output logic ar_valid_o,  // AR valid
    input logic ar_ready_i,  // AR ready
    output axl_pkg::axl_ax_t ar_o,  // AR payload
    // AXI4 manager port: read data
    input logic r_valid_i,  // R valid
    output logic r_ready_o,  // R ready
    input logic [MemDataW-1:0] r_data_i,  // R data
    input axl_pkg::axl_r_meta_t r_i,  // R ID, resp, last
    input logic [MemDataW/64-1:0] r_poison_i  // R poison (RUSER)
);

  axl_mem_mgr #(
      .Cfg   (Cfg),
      .MemIdx(MemIdx)
  ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .csr_i            (csr_i),
      .refill_valid_i   (refill_valid_i),
      .refill_ready_o   (refill_ready_o),
      .refill_i         (refill_i),
      .fill_beat_valid_o(fill_beat_valid_o),
      .fill_beat_o      (fill_beat_o),
      .wb_valid_i       (wb_valid_i),
      .wb_ready_o       (wb_ready_o),
      .wb_i             (wb_i),
      .wb_ack_valid_o   (wb_ack_valid_o),
      .wb_ack_o         (wb_ack_o),
      .aw_valid_o       (aw_valid_o),
      .aw_ready_i       (aw_ready_i),
      .aw_o             (aw_o),
      .w_valid_o        (w_valid_o),
      .w_ready_i        (w_ready_i),
      .w_data_o         (w_data_o),
      .w_strb_o         (w_strb_o),
      .w_poison_o       (w_poison_o),
      .w_last_o         (w_last_o),
      .b_valid_i        (b_valid_i),
      .b_ready_o        (b_ready_o),
      .b_i              (b_i),
      .ar_valid_o       (ar_valid_o),
      .ar_ready_i       (ar_ready_i),
      .ar_o             (ar_o),
      .r_valid_i        (r_valid_i),
      .r_ready_o        (r_ready_o),
      .r_data_i         (r_data_i),
      .r_i              (r_i),
      .r_poison_i       (r_poison_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions: the manager checks its configuration; the wrapper checks only its own index.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_mem_idx, MemIdx < NumMemPorts, "MemIdx must be below NumMemPorts")

endmodule
