// Synthesis top of the stream prefetcher (axl_pf) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the
// prefetcher is passed through unchanged. No logic of its own: latency and handshakes are those
// of axl_pf.
`include "axl_assert.svh"

module axl_syn_pf #(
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
    )
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, low
    input logic test_mode_i,  // scan test mode
    // Configuration
    input axl_pkg::axl_csr_t csr_i,  // register values
    // Training events and MSHR state from the banks
    input logic [NumBanks-1:0] evt_valid_i,  // event strobe
    input axl_pkg::axl_pf_event_t [NumBanks-1:0] evt_i,  // event per bank
    input logic [NumBanks-1:0][axl_pkg::MshrIdxW:0] mshr_free_i,  // free
    // Prefetch requests to the crossbar (requester NumPorts)
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // request taken
    output axl_pkg::axl_req_t req_o,  // prefetch request
    // Responses from the crossbar
    input logic rsp_valid_i,  // response valid
    output logic rsp_ready_o,  // always high
    input axl_pkg::axl_rsp_t rsp_i,  // response, no data
    // Performance monitor
    output logic pmu_pf_issued_o  // prefetch handed to the crossbar
);

  axl_pf #(
      .Cfg(Cfg)
  ) u_pf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_mode_i    (test_mode_i),
      .csr_i          (csr_i),
      .evt_valid_i    (evt_valid_i),
      .evt_i          (evt_i),
      .mshr_free_i    (mshr_free_i),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_ready_o    (rsp_ready_o),
      .rsp_i          (rsp_i),
      .pmu_pf_issued_o(pmu_pf_issued_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions: the prefetcher checks its configuration; the wrapper checks the count that sizes
  // its ports.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks >= 1 && NumBanks <= axl_pkg::MaxBanks,
                  "NumBanks must be 1 to MaxBanks")

endmodule
