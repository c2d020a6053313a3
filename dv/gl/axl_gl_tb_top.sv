// Gate-level testbench top: the testbench of dv/tb/axl_tb_top.sv around the synthesized
// netlist of axl_l2c in the Controller configuration (make gatesim). The netlist has no
// parameters and no RTL hierarchy: the protocol checkers are bound to it with the Controller's
// parameters (dv/gl/axl_gl_bind.sv), the bank monitors are not bound, and storage error
// injection by hierarchy is refused (an error), so only tests that use neither run here.
// Everything else (clocks, resets, interfaces, the test start-up by +test=NAME) is the RTL
// testbench's, in step with it by hand.
//
// Clocks: clk 500 MHz (2 ns), pclk 100 MHz (10 ns) with a phase unrelated to clk. Resets are
// active low, driven by the test through the control interface; both are asserted before the
// first clock edge.
module axl_gl_tb_top #(
    // The netlist's configuration (a build for another one stops at elaboration).
    parameter int unsigned NumPorts = axl_pkg::CfgController.NumPorts,
    parameter int unsigned PortDataW = axl_pkg::CfgController.PortDataW,
    parameter int unsigned NumMemPorts = axl_pkg::CfgController.NumMemPorts,
    parameter int unsigned MemDataW = axl_pkg::CfgController.MemDataW,
    parameter int unsigned CacheBytes = axl_pkg::CfgController.CacheBytes,
    parameter int unsigned NumBanks = axl_pkg::CfgController.NumBanks,
    parameter int unsigned NumWays = axl_pkg::CfgController.NumWays,
    parameter int unsigned NumMshr = axl_pkg::CfgController.NumMshr,
    parameter int unsigned NumWb = axl_pkg::CfgController.NumWb,
    parameter int unsigned NumStreams = axl_pkg::CfgController.NumStreams,
    parameter int unsigned PfBudget = axl_pkg::CfgController.PfBudget,
    parameter int unsigned NumParts = axl_pkg::CfgController.NumParts
);

  import axl_tb_pkg::*;

  localparam int unsigned IfDataW = 128;  // width of every testbench AXI interface
  localparam int unsigned PortStrbW = PortDataW / 8;
  localparam int unsigned MemStrbW = MemDataW / 8;
  localparam realtime ClkHalf = 1.0ns;  // 500 MHz
  localparam realtime PclkHalf = 5.0ns;  // 100 MHz
  localparam realtime PclkPhase = 3.7ns;  // first pclk edge, unrelated to clk
  localparam realtime PorFall = 0.25ns;  // power-on reset assertion, before the first edge
  // The configuration as the design builds it, to name it in the performance lines.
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
  );
  localparam string CfgName = (Cfg == axl_pkg::CfgGateway) ? "gateway" :
      (Cfg == axl_pkg::CfgController) ? "controller" :
      (Cfg == axl_pkg::CfgSmoke) ? "smoke" : "custom";

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic pclk;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(PclkPhase);
    forever #(PclkHalf) pclk = ~pclk;
  end

  axl_tb_ctrl_if u_ctrl (
      .clk (clk),
      .pclk(pclk)
  );

  // Power-on reset: both resets fall before the first clock edge, so that every asynchronously
  // reset flop sees a falling reset edge whatever its random initial state.
  initial begin
    u_ctrl.rst_n   = 1'b1;
    u_ctrl.presetn = 1'b1;
    #(PorFall);
    u_ctrl.rst_n   = 1'b0;
    u_ctrl.presetn = 1'b0;
  end

  // ------------------------------------------------------------------------------------------
  // Interfaces
  // ------------------------------------------------------------------------------------------
  axl_axi_if #(
      .DataW(IfDataW)
  ) u_port_if[NumPorts] (
      .clk  (clk),
      .rst_n(u_ctrl.rst_n)
  );

  axl_axi_dram_if #(
      .DataW(IfDataW)
  ) u_mem_if[NumMemPorts] (
      .clk  (clk),
      .rst_n(u_ctrl.rst_n)
  );

  axl_apb_if u_apb_if (
      .pclk   (pclk),
      .presetn(u_ctrl.presetn)
  );

  // The APB driver drives through a clocking block; until its first drive the requester
  // signals are idle, as APB requires during reset.
  initial begin
    u_apb_if.psel    = 1'b0;
    u_apb_if.penable = 1'b0;
    u_apb_if.pwrite  = 1'b0;
    u_apb_if.paddr   = '0;
    u_apb_if.pwdata  = '0;
    u_apb_if.pstrb   = '0;
    u_apb_if.pprot   = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Design signals, packed over ports
  // ------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] s_awvalid;
  logic [NumPorts-1:0] s_awready;
  logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_awid;
  logic [NumPorts-1:0][axl_pkg::AddrW-1:0] s_awaddr;
  logic [NumPorts-1:0][7:0] s_awlen;
  logic [NumPorts-1:0][2:0] s_awsize;
  logic [NumPorts-1:0][1:0] s_awburst;
  logic [NumPorts-1:0] s_awlock;
  logic [NumPorts-1:0][3:0] s_awcache;
  logic [NumPorts-1:0][2:0] s_awprot;
  logic [NumPorts-1:0][3:0] s_awqos;
  logic [NumPorts-1:0][axl_pkg::UserW-1:0] s_awuser;
  logic [NumPorts-1:0][axl_pkg::AtopW-1:0] s_awatop;
  logic [NumPorts-1:0] s_wvalid;
  logic [NumPorts-1:0] s_wready;
  logic [NumPorts-1:0][PortDataW-1:0] s_wdata;
  logic [NumPorts-1:0][PortStrbW-1:0] s_wstrb;
  logic [NumPorts-1:0] s_wlast;
  logic [NumPorts-1:0] s_bvalid;
  logic [NumPorts-1:0] s_bready;
  logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_bid;
  logic [NumPorts-1:0][1:0] s_bresp;
  logic [NumPorts-1:0] s_arvalid;
  logic [NumPorts-1:0] s_arready;
  logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_arid;
  logic [NumPorts-1:0][axl_pkg::AddrW-1:0] s_araddr;
  logic [NumPorts-1:0][7:0] s_arlen;
  logic [NumPorts-1:0][2:0] s_arsize;
  logic [NumPorts-1:0][1:0] s_arburst;
  logic [NumPorts-1:0] s_arlock;
  logic [NumPorts-1:0][3:0] s_arcache;
  logic [NumPorts-1:0][2:0] s_arprot;
  logic [NumPorts-1:0][3:0] s_arqos;
  logic [NumPorts-1:0][axl_pkg::UserW-1:0] s_aruser;
  logic [NumPorts-1:0] s_rvalid;
  logic [NumPorts-1:0] s_rready;
  logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_rid;
  logic [NumPorts-1:0][PortDataW-1:0] s_rdata;
  logic [NumPorts-1:0][1:0] s_rresp;
  logic [NumPorts-1:0] s_rlast;

  logic [NumMemPorts-1:0] m_awvalid;
  logic [NumMemPorts-1:0] m_awready;
  logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_awid;
  logic [NumMemPorts-1:0][axl_pkg::AddrW-1:0] m_awaddr;
  logic [NumMemPorts-1:0][7:0] m_awlen;
  logic [NumMemPorts-1:0][2:0] m_awsize;
  logic [NumMemPorts-1:0][1:0] m_awburst;
  logic [NumMemPorts-1:0] m_awlock;
  logic [NumMemPorts-1:0][3:0] m_awcache;
  logic [NumMemPorts-1:0][2:0] m_awprot;
  logic [NumMemPorts-1:0][3:0] m_awqos;
  logic [NumMemPorts-1:0] m_wvalid;
  logic [NumMemPorts-1:0] m_wready;
  logic [NumMemPorts-1:0][MemDataW-1:0] m_wdata;
  logic [NumMemPorts-1:0][MemStrbW-1:0] m_wstrb;
  logic [NumMemPorts-1:0] m_wlast;
  logic [NumMemPorts-1:0][MemDataW/64-1:0] m_wuser;
  logic [NumMemPorts-1:0] m_bvalid;
  logic [NumMemPorts-1:0] m_bready;
  logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_bid;
  logic [NumMemPorts-1:0][1:0] m_bresp;
  logic [NumMemPorts-1:0] m_arvalid;
  logic [NumMemPorts-1:0] m_arready;
  logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_arid;
  logic [NumMemPorts-1:0][axl_pkg::AddrW-1:0] m_araddr;
  logic [NumMemPorts-1:0][7:0] m_arlen;
  logic [NumMemPorts-1:0][2:0] m_arsize;
  logic [NumMemPorts-1:0][1:0] m_arburst;
  logic [NumMemPorts-1:0] m_arlock;
  logic [NumMemPorts-1:0][3:0] m_arcache;
  logic [NumMemPorts-1:0][2:0] m_arprot;
  logic [NumMemPorts-1:0][3:0] m_arqos;
  logic [NumMemPorts-1:0] m_rvalid;
  logic [NumMemPorts-1:0] m_rready;
  logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_rid;
  logic [NumMemPorts-1:0][MemDataW-1:0] m_rdata;
  logic [NumMemPorts-1:0][1:0] m_rresp;
  logic [NumMemPorts-1:0] m_rlast;
  logic [NumMemPorts-1:0][MemDataW/64-1:0] m_ruser;


  // Interface handles for the classes, stored by the generate blocks at time zero.
  virtual axl_axi_if #(.DataW(IfDataW)) port_vifs[NumPorts];
  virtual axl_axi_dram_if #(.DataW(IfDataW)) mem_vifs[NumMemPorts];

  // ------------------------------------------------------------------------------------------
  // Slices between the interfaces and the packed design ports
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign s_awvalid[p]          = u_port_if[p].aw_valid;
    assign s_awid[p]             = u_port_if[p].aw_id;
    assign s_awaddr[p]           = u_port_if[p].aw_addr;
    assign s_awlen[p]            = u_port_if[p].aw_len;
    assign s_awsize[p]           = u_port_if[p].aw_size;
    assign s_awburst[p]          = u_port_if[p].aw_burst;
    assign s_awlock[p]           = u_port_if[p].aw_lock;
    assign s_awcache[p]          = u_port_if[p].aw_cache;
    assign s_awprot[p]           = u_port_if[p].aw_prot;
    assign s_awqos[p]            = u_port_if[p].aw_qos;
    assign s_awuser[p]           = u_port_if[p].aw_user;
    assign s_awatop[p]           = u_port_if[p].aw_atop;
    assign u_port_if[p].aw_ready = s_awready[p];
    assign s_wvalid[p]           = u_port_if[p].w_valid;
    assign s_wdata[p]            = u_port_if[p].w_data[PortDataW-1:0];
    assign s_wstrb[p]            = u_port_if[p].w_strb[PortStrbW-1:0];
    assign s_wlast[p]            = u_port_if[p].w_last;
    assign u_port_if[p].w_ready  = s_wready[p];
    assign u_port_if[p].b_valid  = s_bvalid[p];
    assign u_port_if[p].b_id     = s_bid[p];
    assign u_port_if[p].b_resp   = s_bresp[p];
    assign s_bready[p]           = u_port_if[p].b_ready;
    assign s_arvalid[p]          = u_port_if[p].ar_valid;
    assign s_arid[p]             = u_port_if[p].ar_id;
    assign s_araddr[p]           = u_port_if[p].ar_addr;
    assign s_arlen[p]            = u_port_if[p].ar_len;
    assign s_arsize[p]           = u_port_if[p].ar_size;
    assign s_arburst[p]          = u_port_if[p].ar_burst;
    assign s_arlock[p]           = u_port_if[p].ar_lock;
    assign s_arcache[p]          = u_port_if[p].ar_cache;
    assign s_arprot[p]           = u_port_if[p].ar_prot;
    assign s_arqos[p]            = u_port_if[p].ar_qos;
    assign s_aruser[p]           = u_port_if[p].ar_user;
    assign u_port_if[p].ar_ready = s_arready[p];
    assign u_port_if[p].r_valid  = s_rvalid[p];
    assign u_port_if[p].r_id     = s_rid[p];
    assign u_port_if[p].r_data   = IfDataW'(s_rdata[p]);
    assign u_port_if[p].r_resp   = s_rresp[p];
    assign u_port_if[p].r_last   = s_rlast[p];
    assign s_rready[p]           = u_port_if[p].r_ready;

    initial port_vifs[p] = u_port_if[p];

    // The driver drives through a clocking block, so its first values appear at the first
    // clock edge; the valid and ready signals it owns are low from time zero, as AXI requires
    // during reset.
    initial begin
      u_port_if[p].aw_valid = 1'b0;
      u_port_if[p].w_valid  = 1'b0;
      u_port_if[p].ar_valid = 1'b0;
      u_port_if[p].b_ready  = 1'b0;
      u_port_if[p].r_ready  = 1'b0;
    end

    // A test that sends illegal requests on purpose (the error-response tests) switches off the
    // request-side rules of this port's protocol checker while chk_req_rules_off is high; the
    // response-side rules stay on. The plusarg +axl_chk_no_req_rules keeps them off.
    always @(u_ctrl.chk_req_rules_off) begin
      u_dut.u_chk.gen_port[p].u_axi_chk.req_rules_en = (u_ctrl.chk_req_rules_off !== 1'b1) &&
          !$test$plusargs("axl_chk_no_req_rules");
    end

    // A test that drives WLAST mismatches on purpose announces them with
    // chk_wlast_mismatch_ok and reads back how many this port's checker counted.
    always @(u_ctrl.chk_wlast_mismatch_ok) begin
      u_dut.u_chk.gen_port[p].u_axi_chk.wlast_mismatch_ok = u_ctrl.chk_wlast_mismatch_ok === 1'b1;
    end
    always @(u_dut.u_chk.gen_port[p].u_axi_chk.n_wlast_mismatch) begin
      u_ctrl.chk_wlast_mismatches[p] = int'(u_dut.u_chk.gen_port[p].u_axi_chk.n_wlast_mismatch);
    end
  end

  for (genvar m = 0; m < NumMemPorts; m++) begin : gen_mem
    assign u_mem_if[m].aw_valid = m_awvalid[m];
    assign u_mem_if[m].aw_id    = m_awid[m];
    assign u_mem_if[m].aw_addr  = m_awaddr[m];
    assign u_mem_if[m].aw_len   = m_awlen[m];
    assign u_mem_if[m].aw_size  = m_awsize[m];
    assign u_mem_if[m].aw_burst = m_awburst[m];
    assign u_mem_if[m].aw_lock  = m_awlock[m];
    assign u_mem_if[m].aw_cache = m_awcache[m];
    assign u_mem_if[m].aw_prot  = m_awprot[m];
    assign u_mem_if[m].aw_qos   = m_awqos[m];
    assign u_mem_if[m].aw_user  = '0;
    assign u_mem_if[m].aw_atop  = '0;
    assign m_awready[m]         = u_mem_if[m].aw_ready;
    assign u_mem_if[m].w_valid  = m_wvalid[m];
    assign u_mem_if[m].w_data   = IfDataW'(m_wdata[m]);
    assign u_mem_if[m].w_strb   = (IfDataW / 8)'(m_wstrb[m]);
    assign u_mem_if[m].w_last   = m_wlast[m];
    assign u_mem_if[m].w_user   = (IfDataW / 64)'(m_wuser[m]);
    assign m_wready[m]          = u_mem_if[m].w_ready;
    assign m_bvalid[m]          = u_mem_if[m].b_valid;
    assign m_bid[m]             = u_mem_if[m].b_id;
    assign m_bresp[m]           = u_mem_if[m].b_resp;
    assign u_mem_if[m].b_ready  = m_bready[m];
    assign u_mem_if[m].ar_valid = m_arvalid[m];
    assign u_mem_if[m].ar_id    = m_arid[m];
    assign u_mem_if[m].ar_addr  = m_araddr[m];
    assign u_mem_if[m].ar_len   = m_arlen[m];
    assign u_mem_if[m].ar_size  = m_arsize[m];
    assign u_mem_if[m].ar_burst = m_arburst[m];
    assign u_mem_if[m].ar_lock  = m_arlock[m];
    assign u_mem_if[m].ar_cache = m_arcache[m];
    assign u_mem_if[m].ar_prot  = m_arprot[m];
    assign u_mem_if[m].ar_qos   = m_arqos[m];
    assign u_mem_if[m].ar_user  = '0;
    assign m_arready[m]         = u_mem_if[m].ar_ready;
    assign m_rvalid[m]          = u_mem_if[m].r_valid;
    assign m_rid[m]             = u_mem_if[m].r_id;
    assign m_rdata[m]           = u_mem_if[m].r_data[MemDataW-1:0];
    assign m_rresp[m]           = u_mem_if[m].r_resp;
    assign m_rlast[m]           = u_mem_if[m].r_last;
    assign m_ruser[m]           = u_mem_if[m].r_user[MemDataW/64-1:0];
    assign u_mem_if[m].r_ready  = m_rready[m];

    initial mem_vifs[m] = u_mem_if[m];

    // The DRAM model's valid and ready signals are low from time zero (see the ports above).
    initial begin
      u_mem_if[m].aw_ready = 1'b0;
      u_mem_if[m].w_ready  = 1'b0;
      u_mem_if[m].ar_ready = 1'b0;
      u_mem_if[m].b_valid  = 1'b0;
      u_mem_if[m].r_valid  = 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Design under test
  // ------------------------------------------------------------------------------------------
  axl_l2c u_dut (
      .clk_i          (clk),
      .rst_ni         (u_ctrl.rst_n),
      .test_mode_i    (1'b0),
      .s_axi_awvalid_i(s_awvalid),
      .s_axi_awready_o(s_awready),
      .s_axi_awid_i   (s_awid),
      .s_axi_awaddr_i (s_awaddr),
      .s_axi_awlen_i  (s_awlen),
      .s_axi_awsize_i (s_awsize),
      .s_axi_awburst_i(s_awburst),
      .s_axi_awlock_i (s_awlock),
      .s_axi_awcache_i(s_awcache),
      .s_axi_awprot_i (s_awprot),
      .s_axi_awqos_i  (s_awqos),
      .s_axi_awuser_i (s_awuser),
      .s_axi_awatop_i (s_awatop),
      .s_axi_wvalid_i (s_wvalid),
      .s_axi_wready_o (s_wready),
      .s_axi_wdata_i  (s_wdata),
      .s_axi_wstrb_i  (s_wstrb),
      .s_axi_wlast_i  (s_wlast),
      .s_axi_bvalid_o (s_bvalid),
      .s_axi_bready_i (s_bready),
      .s_axi_bid_o    (s_bid),
      .s_axi_bresp_o  (s_bresp),
      .s_axi_arvalid_i(s_arvalid),
      .s_axi_arready_o(s_arready),
      .s_axi_arid_i   (s_arid),
      .s_axi_araddr_i (s_araddr),
      .s_axi_arlen_i  (s_arlen),
      .s_axi_arsize_i (s_arsize),
      .s_axi_arburst_i(s_arburst),
      .s_axi_arlock_i (s_arlock),
      .s_axi_arcache_i(s_arcache),
      .s_axi_arprot_i (s_arprot),
      .s_axi_arqos_i  (s_arqos),
      .s_axi_aruser_i (s_aruser),
      .s_axi_rvalid_o (s_rvalid),
      .s_axi_rready_i (s_rready),
      .s_axi_rid_o    (s_rid),
      .s_axi_rdata_o  (s_rdata),
      .s_axi_rresp_o  (s_rresp),
      .s_axi_rlast_o  (s_rlast),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(m_awready),
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (m_awaddr),
      .m_axi_awlen_o  (m_awlen),
      .m_axi_awsize_o (m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awlock_o (m_awlock),
      .m_axi_awcache_o(m_awcache),
      .m_axi_awprot_o (m_awprot),
      .m_axi_awqos_o  (m_awqos),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (m_wready),
      .m_axi_wdata_o  (m_wdata),
      .m_axi_wstrb_o  (m_wstrb),
      .m_axi_wlast_o  (m_wlast),
      .m_axi_wuser_o  (m_wuser),
      .m_axi_bvalid_i (m_bvalid),
      .m_axi_bready_o (m_bready),
      .m_axi_bid_i    (m_bid),
      .m_axi_bresp_i  (m_bresp),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(m_arready),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (m_araddr),
      .m_axi_arlen_o  (m_arlen),
      .m_axi_arsize_o (m_arsize),
      .m_axi_arburst_o(m_arburst),
      .m_axi_arlock_o (m_arlock),
      .m_axi_arcache_o(m_arcache),
      .m_axi_arprot_o (m_arprot),
      .m_axi_arqos_o  (m_arqos),
      .m_axi_rvalid_i (m_rvalid),
      .m_axi_rready_o (m_rready),
      .m_axi_rid_i    (m_rid),
      .m_axi_rdata_i  (m_rdata),
      .m_axi_rresp_i  (m_rresp),
      .m_axi_rlast_i  (m_rlast),
      .m_axi_ruser_i  (m_ruser),
      .pclk_i         (pclk),
      .presetn_i      (u_ctrl.presetn),
      .psel_i         (u_apb_if.psel),
      .penable_i      (u_apb_if.penable),
      .pwrite_i       (u_apb_if.pwrite),
      .paddr_i        (u_apb_if.paddr),
      .pwdata_i       (u_apb_if.pwdata),
      .pstrb_i        (u_apb_if.pstrb),
      .pprot_i        (u_apb_if.pprot),
      .prdata_o       (u_apb_if.prdata),
      .pready_o       (u_apb_if.pready),
      .pslverr_o      (u_apb_if.pslverr),
      .irq_err_o      (u_ctrl.irq_err),
      .irq_maint_o    (u_ctrl.irq_maint)
  );

  // ------------------------------------------------------------------------------------------
  // Storage error injection flips RAM bits by RTL hierarchy, which the netlist does not have.
  // ------------------------------------------------------------------------------------------
  always @(negedge clk) begin : p_inj_refused
    if (u_ctrl.inj_valid === 1'b1) begin
      $error("storage error injection is not available on the gate-level netlist");
    end
  end

  // The netlist is the Controller configuration; the testbench must be built for it.
  if (Cfg != axl_pkg::CfgController) begin : gen_cfg_check
    $fatal(1, "the gate-level testbench takes the Controller configuration only");
  end

  // Waveforms for debugging: build with --trace-fst +define+AXL_TB_DUMP, run with +dump.
`ifdef AXL_TB_DUMP
  initial begin
    if ($test$plusargs("dump")) begin
      $dumpfile("axl_gl_tb_top.fst");
      $dumpvars(0, axl_gl_tb_top);
    end
  end
`endif

  // ------------------------------------------------------------------------------------------
  // Test start-up
  // ------------------------------------------------------------------------------------------
  initial begin : p_test
    axl_env_cfg cfg;
    axl_test_base test;
    string name;
    cfg = new();
    cfg.num_ports = NumPorts;
    cfg.port_data_w = PortDataW;
    cfg.num_mem_ports = NumMemPorts;
    cfg.mem_data_w = MemDataW;
    cfg.cache_bytes = CacheBytes;
    cfg.num_banks = NumBanks;
    cfg.num_ways = NumWays;
    cfg.num_mshr = NumMshr;
    cfg.num_wb = NumWb;
    cfg.num_streams = NumStreams;
    cfg.pf_budget = PfBudget;
    cfg.num_parts = NumParts;
    cfg.cfg_name = CfgName;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", cfg.seed)) cfg.seed = 1;
    cfg.test_name = name;
    // Let the generate blocks store their interface handles first.
    #1ps;
    for (int p = 0; p < int'(NumPorts); p++) cfg.port_vif[p] = port_vifs[p];
    for (int m = 0; m < int'(NumMemPorts); m++) cfg.mem_vif[m] = mem_vifs[m];
    cfg.apb_vif = u_apb_if;
    cfg.ctrl_vif = u_ctrl;
    test = axl_test_create(name, cfg);
    if (test == null) begin
      $display("TEST FAILED: no test named '%s'", name);
      $finish;
    end
    test.run_test();
    $finish;
  end

endmodule
