// Synthesis top of the maintenance engine (axl_maint) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the engine is
// passed through unchanged. No logic of its own: latency and handshakes are those of axl_maint.
`include "axl_assert.svh"

module axl_syn_maint #(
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
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Configuration: the bank hash of range requests
    input axl_pkg::axl_csr_t csr_i,  // register values
    // Commands from the register block
    input logic cmd_valid_i,  // command valid
    output logic cmd_ready_o,  // queue has room
    input axl_pkg::axl_mnt_cmd_t cmd_i,  // command
    // Status
    output logic done_o,  // one-cycle pulse per completed command
    output axl_pkg::axl_mnt_status_t status_o,  // status of that command
    output logic busy_o,  // a command queued or running
    // Range of a filtered range walk, to every bank
    output axl_pkg::axl_mnt_range_t mnt_range_o,  // bounds, changed only at a filtered start
    // Requests to the crossbar (requester NumPorts+1)
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // request taken
    output axl_pkg::axl_req_t req_o,  // request
    // Responses from the crossbar
    input logic rsp_valid_i,  // response valid
    output logic rsp_ready_o,  // always high
    input axl_pkg::axl_rsp_t rsp_i  // response
);

  axl_maint #(
      .Cfg(Cfg)
  ) u_maint (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .csr_i      (csr_i),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i      (cmd_i),
      .done_o     (done_o),
      .status_o   (status_o),
      .busy_o     (busy_o),
      .mnt_range_o(mnt_range_o),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_o      (req_o),
      .rsp_valid_i(rsp_valid_i),
      .rsp_ready_o(rsp_ready_o),
      .rsp_i      (rsp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions: the engine checks its configuration; the wrapper checks the bank count, which
  // sets the walks it issues.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks >= 1 && NumBanks <= axl_pkg::MaxBanks,
                  "NumBanks must be 1 to MaxBanks")

endmodule
