// Synthesis top of one port front end (axl_port_fe) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the front end
// is passed through unchanged. No logic of its own: latency and handshakes are those of
// axl_port_fe.
`include "axl_assert.svh"

module axl_syn_port_fe #(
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
    parameter int unsigned PortIdx = 0,  // index of this port: request src
    localparam int unsigned DataW = PortDataW  // data width
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, low
    input logic test_mode_i,  // scan test mode
    // AXI write address channel
    input logic aw_valid_i,  // AWVALID
    output logic aw_ready_o,  // AWREADY
    input axl_pkg::axl_ax_t aw_i,  // AW payload
    // AXI write data channel
    input logic w_valid_i,  // WVALID
    output logic w_ready_o,  // WREADY
    input logic [DataW-1:0] w_data_i,  // WDATA
    input logic [DataW/8-1:0] w_strb_i,  // WSTRB
    input logic w_last_i,  // WLAST
    // AXI write response channel
    output logic b_valid_o,  // BVALID
    input logic b_ready_i,  // BREADY
    output axl_pkg::axl_b_t b_o,  // BID, BRESP
    // AXI read address channel
    input logic ar_valid_i,  // ARVALID
    output logic ar_ready_o,  // ARREADY
    input axl_pkg::axl_ax_t ar_i,  // AR payload
    // AXI read data channel
    output logic r_valid_o,  // RVALID
    input logic r_ready_i,  // RREADY
    output logic [DataW-1:0] r_data_o,  // RDATA
    output axl_pkg::axl_r_meta_t r_o,  // RID, RRESP, RLAST
    // Line requests toward the crossbar
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // request taken
    output axl_pkg::axl_req_t req_o,  // request, src=PortIdx
    // Responses from the crossbar
    input logic rsp_valid_i,  // response valid
    output logic rsp_ready_o,  // always high
    input axl_pkg::axl_rsp_t rsp_i,  // response
    // Configuration
    input axl_pkg::axl_csr_t csr_i  // scratchpad base/ways
);

  axl_port_fe #(
      .Cfg    (Cfg),
      .PortIdx(PortIdx)
  ) u_fe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .aw_valid_i (aw_valid_i),
      .aw_ready_o (aw_ready_o),
      .aw_i       (aw_i),
      .w_valid_i  (w_valid_i),
      .w_ready_o  (w_ready_o),
      .w_data_i   (w_data_i),
      .w_strb_i   (w_strb_i),
      .w_last_i   (w_last_i),
      .b_valid_o  (b_valid_o),
      .b_ready_i  (b_ready_i),
      .b_o        (b_o),
      .ar_valid_i (ar_valid_i),
      .ar_ready_o (ar_ready_o),
      .ar_i       (ar_i),
      .r_valid_o  (r_valid_o),
      .r_ready_i  (r_ready_i),
      .r_data_o   (r_data_o),
      .r_o        (r_o),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_o      (req_o),
      .rsp_valid_i(rsp_valid_i),
      .rsp_ready_o(rsp_ready_o),
      .rsp_i      (rsp_i),
      .csr_i      (csr_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions: the front end checks its configuration; the wrapper checks only its own index.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_port_idx, PortIdx < NumPorts, "PortIdx must be below NumPorts")

endmodule
