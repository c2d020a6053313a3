// Synthesis top of the register block (axl_regs) for the per-unit flow in syn/.
//
// The layout flow sets top-level parameters as integers, so the configuration is taken as the
// top level's integer parameters and built with axl_pkg::cfg_build; every port of the block is
// passed through unchanged. No logic of its own: latency, handshakes and the clock-domain
// crossing are those of axl_regs.
`include "axl_assert.svh"

module axl_syn_regs #(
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
    // APB4 subordinate (pclk_i domain)
    input logic pclk_i,  // APB clock
    input logic presetn_i,  // APB reset, active low (synchronized in the block)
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
    input logic [NumBanks-1:0] err_valid_i,  // record strobe per bank
    input axl_pkg::axl_err_rec_t [NumBanks-1:0] err_i,  // record per bank
    // Error injection and performance events
    output axl_pkg::axl_inj_t inj_o,  // injection command
    input logic [NumBanks-1:0] inj_done_i,  // injection performed, per bank
    input axl_pkg::axl_pmu_evt_t [NumBanks-1:0] pmu_evt_i,  // events per bank
    input logic pmu_pf_issued_i,  // prefetch issued
    // Maintenance engine
    output logic mnt_cmd_valid_o,  // command pending
    input logic mnt_cmd_ready_i,  // command taken
    output axl_pkg::axl_mnt_cmd_t mnt_cmd_o,  // command
    input logic mnt_done_i,  // a command completed
    input axl_pkg::axl_mnt_status_t mnt_status_i,  // its completion status
    input logic mnt_busy_i,  // a command queued or run
    // Bank status for the scratchpad drain
    input logic [NumBanks-1:0] idle_i,  // nothing in flight
    // Interrupts (clk_i domain, level)
    output logic irq_err_o,  // error interrupt
    output logic irq_maint_o  // maintenance interrupt
);

  axl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .pclk_i         (pclk_i),
      .presetn_i      (presetn_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_mode_i    (test_mode_i),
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
  // Assertions: the block checks its configuration; the wrapper checks the bank count that sizes
  // its ports.
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks >= 1 && NumBanks <= axl_pkg::MaxBanks,
                  "NumBanks must be 1 to MaxBanks")

endmodule
