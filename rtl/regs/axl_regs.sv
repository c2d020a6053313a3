// Register block of Axial-L2C: APB4 subordinate in the pclk_i domain, register file in the
// clk_i domain, joined by two axl_cdc_handshake crossings (request and response).
//
// presetn_i is synchronized here for deassertion (axl_rst_sync on pclk_i), once: the top level
// passes the pin straight through. rst_ni must already be synchronized to clk_i by the top
// level, as for every core-domain unit. Both resets are asserted together; a reset of one
// domain alone while an access is in flight loses it.
// The crossings accept any ratio between pclk_i and clk_i. An access takes two crossings; PREADY
// stays low until the response is back. Every output except the APB ones is in the clk_i
// domain: csr_o and the maintenance command from registers, irq_err_o and irq_maint_o as
// registered levels of IRQ_STATUS & IRQ_ENABLE. doc/registers.rst gives the map, the access
// errors (PSLVERR), the software sequences and the access latency.
// Handshakes: mnt_cmd_* is valid/ready; err_valid_i, mnt_done_i (with mnt_status_i),
// inj_o.valid, inj_done_i and the performance events are one-cycle strobes.
`include "axl_assert.svh"

module axl_regs #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway
) (
    // APB4 subordinate (pclk_i domain)
    input logic pclk_i,  // APB clock
    input logic presetn_i,  // APB reset, active low (the pin: synchronized here)
    input logic psel_i,  // PSEL
    input logic penable_i,  // PENABLE
    input logic pwrite_i,  // PWRITE
    input logic [axl_pkg::ApbAddrW-1:0] paddr_i,  // PADDR
    input logic [axl_regs_pkg::RegW-1:0] pwdata_i,  // PWDATA
    input logic [axl_regs_pkg::StrbW-1:0] pstrb_i,  // PSTRB
    input logic [2:0] pprot_i,  // PPROT (not checked)
    output logic [axl_regs_pkg::RegW-1:0] prdata_o,  // PRDATA
    output logic pready_o,  // PREADY
    output logic pslverr_o,  // PSLVERR
    // Core clock domain
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, synchronized
    input logic test_mode_i,  // scan test mode
    // Configuration to the units
    output axl_pkg::axl_csr_t csr_o,  // register values
    // Error records from the banks
    input logic [Cfg.NumBanks-1:0] err_valid_i,  // record strobe per bank
    input axl_pkg::axl_err_rec_t [Cfg.NumBanks-1:0] err_i,  // record per bank
    // Error injection to the banks
    output axl_pkg::axl_inj_t inj_o,  // injection command (valid is a strobe)
    input logic [Cfg.NumBanks-1:0] inj_done_i,  // injection performed, per bank
    // Performance events
    input axl_pkg::axl_pmu_evt_t [Cfg.NumBanks-1:0] pmu_evt_i,  // per bank
    input logic pmu_pf_issued_i,  // prefetch issued (strobe)
    // Maintenance engine
    output logic mnt_cmd_valid_o,  // command pending
    input logic mnt_cmd_ready_i,  // command taken
    output axl_pkg::axl_mnt_cmd_t mnt_cmd_o,  // command
    input logic mnt_done_i,  // a command completed
    input axl_pkg::axl_mnt_status_t mnt_status_i,  // its completion status
    input logic mnt_busy_i,  // a command queued or run
    // Bank status for the scratchpad drain
    input logic [Cfg.NumBanks-1:0] idle_i,  // nothing in flight
    // Interrupts (clk_i domain, level)
    output logic irq_err_o,  // error interrupt
    output logic irq_maint_o  // maintenance interrupt
);

  localparam int unsigned ReqW = $bits(axl_regs_pkg::axl_regs_req_t);
  localparam int unsigned RspW = $bits(axl_regs_pkg::axl_regs_rsp_t);

  logic                        apb_rst_n;  // presetn_i, deassertion synchronized to pclk_i
  // Request crossing
  logic                        apb_req_valid;
  logic                        apb_req_ready;
  axl_regs_pkg::axl_regs_req_t apb_req;
  logic                        core_req_valid;
  logic                        core_req_ready;
  axl_regs_pkg::axl_regs_req_t core_req;
  // Response crossing
  logic                        core_rsp_valid;
  logic                        core_rsp_ready;
  axl_regs_pkg::axl_regs_rsp_t core_rsp;
  logic                        apb_rsp_valid;
  logic                        apb_rsp_ready;
  axl_regs_pkg::axl_regs_rsp_t apb_rsp;

  axl_rst_sync i_apb_rst_sync (
      .clk_i      (pclk_i),
      .rst_ni     (presetn_i),
      .test_mode_i(test_mode_i),
      .rst_no     (apb_rst_n)
  );

  axl_regs_apb i_apb (
      .clk_i      (pclk_i),
      .rst_ni     (apb_rst_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .req_valid_o(apb_req_valid),
      .req_ready_i(apb_req_ready),
      .req_o      (apb_req),
      .rsp_valid_i(apb_rsp_valid),
      .rsp_ready_o(apb_rsp_ready),
      .rsp_i      (apb_rsp)
  );

  axl_cdc_handshake #(
      .Width(ReqW)
  ) i_cdc_req (
      .src_clk_i  (pclk_i),
      .src_rst_ni (apb_rst_n),
      .src_valid_i(apb_req_valid),
      .src_ready_o(apb_req_ready),
      .src_data_i (apb_req),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(core_req_valid),
      .dst_ready_i(core_req_ready),
      .dst_data_o (core_req)
  );

  axl_cdc_handshake #(
      .Width(RspW)
  ) i_cdc_rsp (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(core_rsp_valid),
      .src_ready_o(core_rsp_ready),
      .src_data_i (core_rsp),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (apb_rst_n),
      .dst_valid_o(apb_rsp_valid),
      .dst_ready_i(apb_rsp_ready),
      .dst_data_o (apb_rsp)
  );

  axl_regs_file #(
      .Cfg(Cfg)
  ) i_file (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (core_req_valid),
      .req_ready_o    (core_req_ready),
      .req_i          (core_req),
      .rsp_valid_o    (core_rsp_valid),
      .rsp_ready_i    (core_rsp_ready),
      .rsp_o          (core_rsp),
      .csr_o          (csr_o),
      .err_valid_i    (err_valid_i),
      .err_i          (err_i),
      .inj_o          (inj_o),
      .inj_done_i     (inj_done_i),
      .pmu_evt_i      (pmu_evt_i),
      .pmu_pf_issued_i(pmu_pf_issued_i),
      .mnt_cmd_valid_o(mnt_cmd_valid_o),
      .mnt_cmd_ready_i(mnt_cmd_ready_i),
      .mnt_cmd_o      (mnt_cmd_o),
      .mnt_done_i     (mnt_done_i),
      .mnt_status_i   (mnt_status_i),
      .mnt_busy_i     (mnt_busy_i),
      .idle_i         (idle_i),
      .irq_err_o      (irq_err_o),
      .irq_maint_o    (irq_maint_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "Cfg is not a legal configuration")

  // Crossing rules on the APB side: the request source holds its payload until taken; the
  // response crossing holds its output until the transfer completes.
  `AXL_ASSERT_HANDSHAKE(a_cdc_req_src, apb_req_valid, apb_req_ready, apb_req, pclk_i, apb_rst_n)
  `AXL_ASSERT_HANDSHAKE(a_cdc_rsp_dst, apb_rsp_valid, apb_rsp_ready, apb_rsp, pclk_i, apb_rst_n)
  // PREADY always takes the response it answers with (others are dropped by axl_regs_apb).
  `AXL_ASSERT(a_cdc_rsp_pready, pready_o && psel_i && penable_i |-> apb_rsp_valid && apb_rsp_ready,
              pclk_i, apb_rst_n)
  // Core side: the response source holds its payload until taken; the request crossing holds
  // its output until the register file takes it.
  `AXL_ASSERT_HANDSHAKE(a_cdc_rsp_src, core_rsp_valid, core_rsp_ready, core_rsp)
  `AXL_ASSERT_HANDSHAKE(a_cdc_req_dst, core_req_valid, core_req_ready, core_req)
  `AXL_ASSERT_KNOWN(a_apb_out_known, {pready_o, pslverr_o}, pclk_i, apb_rst_n)
  `AXL_ASSERT_KNOWN(a_core_out_known, {csr_o, mnt_cmd_valid_o, inj_o, irq_err_o, irq_maint_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
