// Protocol checkers of the whole cache, bound to axl_l2c (see axl_bind.sv): one AXI checker per
// subordinate port (the cache accepts 32 reads and 16 writes per port), one per manager port
// (outstanding reads limited by the MSHRs and writes by the write-back entries of the banks the
// port serves, since downstream IDs are {bank, MSHR} and {bank, write-back entry}), the APB
// checker, and known interrupt outputs. Ports carry the names of the top level's ports so that
// the bind connects them with .*.
// CacheBytes, NumWays, NumStreams, PfBudget and NumParts are not used by the checkers; they are
// parameters so that the bind passes the top level's whole parameter set.
/* verilator lint_off UNUSEDPARAM */
module axl_l2c_checkers #(
    parameter int unsigned NumPorts = 4,
    parameter int unsigned PortDataW = 128,
    parameter int unsigned NumMemPorts = 2,
    parameter int unsigned MemDataW = 128,
    parameter int unsigned CacheBytes = 1048576,
    parameter int unsigned NumBanks = 4,
    parameter int unsigned NumWays = 16,
    parameter int unsigned NumMshr = 16,
    parameter int unsigned NumWb = 8,
    parameter int unsigned NumStreams = 16,
    parameter int unsigned PfBudget = 64,
    parameter int unsigned NumParts = 8
) (
    /* verilator lint_on UNUSEDPARAM */
    input logic                                              clk_i,
    input logic                                              rst_ni,
    // Subordinate ports
    input logic [         NumPorts-1:0]                      s_axi_awvalid_i,
    input logic [         NumPorts-1:0]                      s_axi_awready_o,
    input logic [         NumPorts-1:0][   axl_pkg::IdW-1:0] s_axi_awid_i,
    input logic [         NumPorts-1:0][ axl_pkg::AddrW-1:0] s_axi_awaddr_i,
    input logic [         NumPorts-1:0][                7:0] s_axi_awlen_i,
    input logic [         NumPorts-1:0][                2:0] s_axi_awsize_i,
    input logic [         NumPorts-1:0][                1:0] s_axi_awburst_i,
    input logic [         NumPorts-1:0]                      s_axi_awlock_i,
    input logic [         NumPorts-1:0][                3:0] s_axi_awcache_i,
    input logic [         NumPorts-1:0][                2:0] s_axi_awprot_i,
    input logic [         NumPorts-1:0][                3:0] s_axi_awqos_i,
    input logic [         NumPorts-1:0][ axl_pkg::UserW-1:0] s_axi_awuser_i,
    input logic [         NumPorts-1:0][ axl_pkg::AtopW-1:0] s_axi_awatop_i,
    input logic [         NumPorts-1:0]                      s_axi_wvalid_i,
    input logic [         NumPorts-1:0]                      s_axi_wready_o,
    input logic [         NumPorts-1:0][      PortDataW-1:0] s_axi_wdata_i,
    input logic [         NumPorts-1:0][    PortDataW/8-1:0] s_axi_wstrb_i,
    input logic [         NumPorts-1:0]                      s_axi_wlast_i,
    input logic [         NumPorts-1:0]                      s_axi_bvalid_o,
    input logic [         NumPorts-1:0]                      s_axi_bready_i,
    input logic [         NumPorts-1:0][   axl_pkg::IdW-1:0] s_axi_bid_o,
    input logic [         NumPorts-1:0][                1:0] s_axi_bresp_o,
    input logic [         NumPorts-1:0]                      s_axi_arvalid_i,
    input logic [         NumPorts-1:0]                      s_axi_arready_o,
    input logic [         NumPorts-1:0][   axl_pkg::IdW-1:0] s_axi_arid_i,
    input logic [         NumPorts-1:0][ axl_pkg::AddrW-1:0] s_axi_araddr_i,
    input logic [         NumPorts-1:0][                7:0] s_axi_arlen_i,
    input logic [         NumPorts-1:0][                2:0] s_axi_arsize_i,
    input logic [         NumPorts-1:0][                1:0] s_axi_arburst_i,
    input logic [         NumPorts-1:0]                      s_axi_arlock_i,
    input logic [         NumPorts-1:0][                3:0] s_axi_arcache_i,
    input logic [         NumPorts-1:0][                2:0] s_axi_arprot_i,
    input logic [         NumPorts-1:0][                3:0] s_axi_arqos_i,
    input logic [         NumPorts-1:0][ axl_pkg::UserW-1:0] s_axi_aruser_i,
    input logic [         NumPorts-1:0]                      s_axi_rvalid_o,
    input logic [         NumPorts-1:0]                      s_axi_rready_i,
    input logic [         NumPorts-1:0][   axl_pkg::IdW-1:0] s_axi_rid_o,
    input logic [         NumPorts-1:0][      PortDataW-1:0] s_axi_rdata_o,
    input logic [         NumPorts-1:0][                1:0] s_axi_rresp_o,
    input logic [         NumPorts-1:0]                      s_axi_rlast_o,
    // Manager ports
    input logic [      NumMemPorts-1:0]                      m_axi_awvalid_o,
    input logic [      NumMemPorts-1:0]                      m_axi_awready_i,
    input logic [      NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_awid_o,
    input logic [      NumMemPorts-1:0][ axl_pkg::AddrW-1:0] m_axi_awaddr_o,
    input logic [      NumMemPorts-1:0][                7:0] m_axi_awlen_o,
    input logic [      NumMemPorts-1:0][                2:0] m_axi_awsize_o,
    input logic [      NumMemPorts-1:0][                1:0] m_axi_awburst_o,
    input logic [      NumMemPorts-1:0]                      m_axi_awlock_o,
    input logic [      NumMemPorts-1:0][                3:0] m_axi_awcache_o,
    input logic [      NumMemPorts-1:0][                2:0] m_axi_awprot_o,
    input logic [      NumMemPorts-1:0][                3:0] m_axi_awqos_o,
    input logic [      NumMemPorts-1:0]                      m_axi_wvalid_o,
    input logic [      NumMemPorts-1:0]                      m_axi_wready_i,
    input logic [      NumMemPorts-1:0][       MemDataW-1:0] m_axi_wdata_o,
    input logic [      NumMemPorts-1:0][     MemDataW/8-1:0] m_axi_wstrb_o,
    input logic [      NumMemPorts-1:0]                      m_axi_wlast_o,
    input logic [      NumMemPorts-1:0]                      m_axi_bvalid_i,
    input logic [      NumMemPorts-1:0]                      m_axi_bready_o,
    input logic [      NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_bid_i,
    input logic [      NumMemPorts-1:0][                1:0] m_axi_bresp_i,
    input logic [      NumMemPorts-1:0]                      m_axi_arvalid_o,
    input logic [      NumMemPorts-1:0]                      m_axi_arready_i,
    input logic [      NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_arid_o,
    input logic [      NumMemPorts-1:0][ axl_pkg::AddrW-1:0] m_axi_araddr_o,
    input logic [      NumMemPorts-1:0][                7:0] m_axi_arlen_o,
    input logic [      NumMemPorts-1:0][                2:0] m_axi_arsize_o,
    input logic [      NumMemPorts-1:0][                1:0] m_axi_arburst_o,
    input logic [      NumMemPorts-1:0]                      m_axi_arlock_o,
    input logic [      NumMemPorts-1:0][                3:0] m_axi_arcache_o,
    input logic [      NumMemPorts-1:0][                2:0] m_axi_arprot_o,
    input logic [      NumMemPorts-1:0][                3:0] m_axi_arqos_o,
    input logic [      NumMemPorts-1:0]                      m_axi_rvalid_i,
    input logic [      NumMemPorts-1:0]                      m_axi_rready_o,
    input logic [      NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_rid_i,
    input logic [      NumMemPorts-1:0][       MemDataW-1:0] m_axi_rdata_i,
    input logic [      NumMemPorts-1:0][                1:0] m_axi_rresp_i,
    input logic [      NumMemPorts-1:0]                      m_axi_rlast_i,
    // APB4 register port
    input logic                                              pclk_i,
    input logic                                              presetn_i,
    input logic                                              psel_i,
    input logic                                              penable_i,
    input logic                                              pwrite_i,
    input logic [axl_pkg::ApbAddrW-1:0]                      paddr_i,
    input logic [                 31:0]                      pwdata_i,
    input logic [                  3:0]                      pstrb_i,
    input logic [                  2:0]                      pprot_i,
    input logic [                 31:0]                      prdata_o,
    input logic                                              pready_o,
    input logic                                              pslverr_o,
    // Interrupts
    input logic                                              irq_err_o,
    input logic                                              irq_maint_o
);

  `include "axl_assert.svh"

  // Banks served by one manager port, and so its downstream read and write ID spaces.
  localparam int unsigned BanksPerMem = NumBanks / NumMemPorts;
  localparam int unsigned MemMaxRd = BanksPerMem * NumMshr;
  // Write-backs outstanding per bank: axl_pkg::cfg_wb_out, the larger of NumMshr and NumWb.
  localparam int unsigned MemMaxWr = BanksPerMem * ((NumMshr > NumWb) ? NumMshr : NumWb);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    axl_axi_checker #(
        .DataW  (PortDataW),
        .SubPort(1'b1),
        .MaxRd  (axl_pkg::PortRdOutstanding),
        .MaxWr  (axl_pkg::PortWrOutstanding)
    ) u_axi_chk (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .aw_valid_i(s_axi_awvalid_i[p]),
        .aw_ready_i(s_axi_awready_o[p]),
        .aw_id_i   (s_axi_awid_i[p]),
        .aw_addr_i (s_axi_awaddr_i[p]),
        .aw_len_i  (s_axi_awlen_i[p]),
        .aw_size_i (s_axi_awsize_i[p]),
        .aw_burst_i(s_axi_awburst_i[p]),
        .aw_lock_i (s_axi_awlock_i[p]),
        .aw_cache_i(s_axi_awcache_i[p]),
        .aw_prot_i (s_axi_awprot_i[p]),
        .aw_qos_i  (s_axi_awqos_i[p]),
        .aw_user_i (s_axi_awuser_i[p]),
        .aw_atop_i (s_axi_awatop_i[p]),
        .w_valid_i (s_axi_wvalid_i[p]),
        .w_ready_i (s_axi_wready_o[p]),
        .w_data_i  (s_axi_wdata_i[p]),
        .w_strb_i  (s_axi_wstrb_i[p]),
        .w_last_i  (s_axi_wlast_i[p]),
        .b_valid_i (s_axi_bvalid_o[p]),
        .b_ready_i (s_axi_bready_i[p]),
        .b_id_i    (s_axi_bid_o[p]),
        .b_resp_i  (s_axi_bresp_o[p]),
        .ar_valid_i(s_axi_arvalid_i[p]),
        .ar_ready_i(s_axi_arready_o[p]),
        .ar_id_i   (s_axi_arid_i[p]),
        .ar_addr_i (s_axi_araddr_i[p]),
        .ar_len_i  (s_axi_arlen_i[p]),
        .ar_size_i (s_axi_arsize_i[p]),
        .ar_burst_i(s_axi_arburst_i[p]),
        .ar_lock_i (s_axi_arlock_i[p]),
        .ar_cache_i(s_axi_arcache_i[p]),
        .ar_prot_i (s_axi_arprot_i[p]),
        .ar_qos_i  (s_axi_arqos_i[p]),
        .ar_user_i (s_axi_aruser_i[p]),
        .r_valid_i (s_axi_rvalid_o[p]),
        .r_ready_i (s_axi_rready_i[p]),
        .r_id_i    (s_axi_rid_o[p]),
        .r_data_i  (s_axi_rdata_o[p]),
        .r_resp_i  (s_axi_rresp_o[p]),
        .r_last_i  (s_axi_rlast_o[p])
    );
  end

  for (genvar m = 0; m < NumMemPorts; m++) begin : gen_mem
    axl_axi_checker #(
        .DataW  (MemDataW),
        .SubPort(1'b0),
        .MaxRd  (MemMaxRd),
        .MaxWr  (MemMaxWr)
    ) u_axi_chk (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .aw_valid_i(m_axi_awvalid_o[m]),
        .aw_ready_i(m_axi_awready_i[m]),
        .aw_id_i   (m_axi_awid_o[m]),
        .aw_addr_i (m_axi_awaddr_o[m]),
        .aw_len_i  (m_axi_awlen_o[m]),
        .aw_size_i (m_axi_awsize_o[m]),
        .aw_burst_i(m_axi_awburst_o[m]),
        .aw_lock_i (m_axi_awlock_o[m]),
        .aw_cache_i(m_axi_awcache_o[m]),
        .aw_prot_i (m_axi_awprot_o[m]),
        .aw_qos_i  (m_axi_awqos_o[m]),
        .aw_user_i ('0),
        .aw_atop_i ('0),
        .w_valid_i (m_axi_wvalid_o[m]),
        .w_ready_i (m_axi_wready_i[m]),
        .w_data_i  (m_axi_wdata_o[m]),
        .w_strb_i  (m_axi_wstrb_o[m]),
        .w_last_i  (m_axi_wlast_o[m]),
        .b_valid_i (m_axi_bvalid_i[m]),
        .b_ready_i (m_axi_bready_o[m]),
        .b_id_i    (m_axi_bid_i[m]),
        .b_resp_i  (m_axi_bresp_i[m]),
        .ar_valid_i(m_axi_arvalid_o[m]),
        .ar_ready_i(m_axi_arready_i[m]),
        .ar_id_i   (m_axi_arid_o[m]),
        .ar_addr_i (m_axi_araddr_o[m]),
        .ar_len_i  (m_axi_arlen_o[m]),
        .ar_size_i (m_axi_arsize_o[m]),
        .ar_burst_i(m_axi_arburst_o[m]),
        .ar_lock_i (m_axi_arlock_o[m]),
        .ar_cache_i(m_axi_arcache_o[m]),
        .ar_prot_i (m_axi_arprot_o[m]),
        .ar_qos_i  (m_axi_arqos_o[m]),
        .ar_user_i ('0),
        .r_valid_i (m_axi_rvalid_i[m]),
        .r_ready_i (m_axi_rready_o[m]),
        .r_id_i    (m_axi_rid_i[m]),
        .r_data_i  (m_axi_rdata_i[m]),
        .r_resp_i  (m_axi_rresp_i[m]),
        .r_last_i  (m_axi_rlast_i[m])
    );
  end

  axl_apb_checker u_apb_chk (
      .pclk_i   (pclk_i),
      .presetn_i(presetn_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_i (prdata_o),
      .pready_i (pready_o),
      .pslverr_i(pslverr_o)
  );

`ifndef AXL_ASSERT_OFF
  `AXL_ASSERT_KNOWN(irq_known, {irq_err_o, irq_maint_o})
`endif

  `AXL_ELAB_CHECK(gen_mem_split_check, NumMemPorts >= 1 && NumBanks % NumMemPorts == 0,
                  "NumBanks must be a multiple of NumMemPorts")

endmodule
