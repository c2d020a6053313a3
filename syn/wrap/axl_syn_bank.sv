// Synthesis top of one cache bank (axl_bank) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the bank is
// passed through unchanged. No logic of its own: latency and handshakes are those of axl_bank.
`include "axl_assert.svh"

module axl_syn_bank #(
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
    parameter int unsigned BankIdx = 0,  // index of this bank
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
    )
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Requests from the crossbar
    input logic req_valid_i,  // request
    output logic req_ready_o,  // request accepted
    input axl_pkg::axl_req_t req_i,  // request payload
    // Responses to the crossbar
    output logic rsp_valid_o,  // response
    input logic rsp_ready_i,  // response taken
    output axl_pkg::axl_rsp_t rsp_o,  // response payload
    // Memory side: refills, fills, write-backs
    output logic refill_valid_o,  // refill read request
    input logic refill_ready_i,  // refill taken
    output axl_pkg::axl_refill_req_t refill_o,  // line, critical offset, MSHR
    input logic fill_beat_valid_i,  // refill beat (always taken)
    input axl_pkg::axl_fill_beat_t fill_beat_i,  // MSHR, position, data, poison, resp, last
    output logic wb_valid_o,  // write-back request
    input logic wb_ready_i,  // write-back taken
    output axl_pkg::axl_wb_req_t wb_o,  // line, entry, data, strobes
    input logic wb_ack_valid_i,  // write-back acknowledged
    input axl_pkg::axl_wb_ack_t wb_ack_i,  // entry, response
    // Prefetcher
    output logic pf_evt_valid_o,  // prefetch training event
    output axl_pkg::axl_pf_event_t pf_evt_o,  // event
    output logic [axl_pkg::MshrIdxW:0] mshr_free_o,  // free MSHR entries
    // Performance monitor
    output axl_pkg::axl_pmu_evt_t pmu_evt_o,  // events of this bank
    // Errors
    output logic err_valid_o,  // error record
    output axl_pkg::axl_err_rec_t err_o,  // record
    // Error injection
    input axl_pkg::axl_inj_t inj_i,  // injection command
    output logic inj_done_o,  // injection performed
    // Configuration and status
    input axl_pkg::axl_csr_t csr_i,  // partition and scratchpad ways
    input axl_pkg::axl_mnt_range_t mnt_range_i,  // range of a filtered maintenance walk
    output logic idle_o  // nothing in flight
);

  axl_bank #(
      .Cfg    (Cfg),
      .BankIdx(BankIdx)
  ) u_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_o            (rsp_o),
      .refill_valid_o   (refill_valid_o),
      .refill_ready_i   (refill_ready_i),
      .refill_o         (refill_o),
      .fill_beat_valid_i(fill_beat_valid_i),
      .fill_beat_i      (fill_beat_i),
      .wb_valid_o       (wb_valid_o),
      .wb_ready_i       (wb_ready_i),
      .wb_o             (wb_o),
      .wb_ack_valid_i   (wb_ack_valid_i),
      .wb_ack_i         (wb_ack_i),
      .pf_evt_valid_o   (pf_evt_valid_o),
      .pf_evt_o         (pf_evt_o),
      .mshr_free_o      (mshr_free_o),
      .pmu_evt_o        (pmu_evt_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o),
      .inj_i            (inj_i),
      .inj_done_o       (inj_done_o),
      .csr_i            (csr_i),
      .mnt_range_i      (mnt_range_i),
      .idle_o           (idle_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions: the bank checks its configuration; the wrapper checks only its own index.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_bank_idx, BankIdx < NumBanks, "BankIdx must be below NumBanks")

endmodule
