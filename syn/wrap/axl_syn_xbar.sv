// Synthesis top of the request crossbar (axl_xbar) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the crossbar
// is passed through unchanged. No logic of its own: latency and handshakes are those of
// axl_xbar.
`include "axl_assert.svh"

module axl_syn_xbar #(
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
    localparam int unsigned NumReq = NumPorts + axl_pkg::NumAuxSrc  // requesters
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, low
    input logic test_mode_i,  // scan test mode
    // Configuration
    input axl_pkg::axl_csr_t csr_i,  // register values
    // Requester side: ports 0 .. NumPorts-1, prefetcher NumPorts, maintenance NumPorts+1
    input logic [NumReq-1:0] req_valid_i,  // head request valid
    output logic [NumReq-1:0] req_ready_o,  // head request accepted
    input axl_pkg::axl_req_t [NumReq-1:0] req_i,  // head request
    output logic [NumReq-1:0] rsp_valid_o,  // response valid
    input logic [NumReq-1:0] rsp_ready_i,  // response taken
    output axl_pkg::axl_rsp_t [NumReq-1:0] rsp_o,  // response
    // Bank side
    output logic [NumBanks-1:0] bank_req_valid_o,  // request to bank valid
    input logic [NumBanks-1:0] bank_req_ready_i,  // bank takes the request
    output axl_pkg::axl_req_t [NumBanks-1:0] bank_req_o,  // request to bank
    input logic [NumBanks-1:0] bank_rsp_valid_i,  // bank response valid
    output logic [NumBanks-1:0] bank_rsp_ready_o,  // bank response taken
    input axl_pkg::axl_rsp_t [NumBanks-1:0] bank_rsp_i  // bank response
);

  axl_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (test_mode_i),
      .csr_i           (csr_i),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_i           (req_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_o           (rsp_o),
      .bank_req_valid_o(bank_req_valid_o),
      .bank_req_ready_i(bank_req_ready_i),
      .bank_req_o      (bank_req_o),
      .bank_rsp_valid_i(bank_rsp_valid_i),
      .bank_rsp_ready_o(bank_rsp_ready_o),
      .bank_rsp_i      (bank_rsp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions: the crossbar checks its configuration; the wrapper checks the counts that size
  // its ports.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_ports, NumPorts >= 1 && NumPorts <= axl_pkg::MaxPorts,
                  "NumPorts must be 1 to MaxPorts")
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks >= 1 && NumBanks <= axl_pkg::MaxBanks,
                  "NumBanks must be 1 to MaxBanks")

endmodule
