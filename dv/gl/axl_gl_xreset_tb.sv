// Four-state reset check of the synthesized netlist of axl_l2c, Controller configuration, in
// Icarus (make gatesim): every flop and macro word starts unknown (X), both resets are low
// from time zero with both clocks running, every valid and ready input is low and every other
// input (addresses, IDs, data, attributes) stays X for the whole run. After both resets rise,
// every control output (the subordinate ports' ready and valid signals, the manager ports'
// valid and ready signals, PREADY and the two interrupts) must be 0 or 1 at every rising clk
// edge for CheckCycles cycles. Prints one line per output that is unknown after reset and
// "XRESET PASSED" or "XRESET FAILED".
// Widths: the Controller's (two 64-bit subordinate ports, one 64-bit manager port, axl_pkg's
// ID, address, user and APB widths); a netlist of another width fails the port-width check of
// the make rule.
`timescale 1ns / 1ps

module axl_gl_xreset_tb;

  localparam integer NumPorts = 2;  // subordinate ports
  localparam integer PortDataW = 64;  // subordinate data width
  localparam integer MemDataW = 64;  // manager data width
  localparam integer IdW = 6;  // subordinate ID width
  localparam integer MemIdW = 6;  // manager ID width
  localparam integer AddrW = 40;  // address width
  localparam integer UserW = 5;  // AxUSER width
  localparam integer AtopW = 6;  // AWATOP width
  localparam integer ApbAddrW = 12;  // APB address width
  localparam integer ResetCycles = 40;  // clk cycles with rst_ni low
  localparam integer CheckCycles = 2000;  // clk cycles checked after the resets rise
  localparam integer NumCtl = 5 * NumPorts + 8;  // control outputs checked

  reg clk;
  reg pclk;
  reg rst_n;
  reg presetn;

  // Valid and ready inputs: low during the whole run (no traffic).
  reg [NumPorts-1:0] s_awvalid;
  reg [NumPorts-1:0] s_wvalid;
  reg [NumPorts-1:0] s_bready;
  reg [NumPorts-1:0] s_arvalid;
  reg [NumPorts-1:0] s_rready;
  reg m_awready;
  reg m_wready;
  reg m_bvalid;
  reg m_arready;
  reg m_rvalid;
  reg psel;
  reg penable;

  // Every other input: unknown for the whole run.
  wire [NumPorts*IdW-1:0] s_id = {NumPorts * IdW{1'bx}};
  wire [NumPorts*AddrW-1:0] s_addr = {NumPorts * AddrW{1'bx}};
  wire [NumPorts*8-1:0] s_len = {NumPorts * 8{1'bx}};
  wire [NumPorts*3-1:0] s_size = {NumPorts * 3{1'bx}};
  wire [NumPorts*2-1:0] s_burst = {NumPorts * 2{1'bx}};
  wire [NumPorts-1:0] s_lock = {NumPorts{1'bx}};
  wire [NumPorts*4-1:0] s_cache = {NumPorts * 4{1'bx}};
  wire [NumPorts*3-1:0] s_prot = {NumPorts * 3{1'bx}};
  wire [NumPorts*4-1:0] s_qos = {NumPorts * 4{1'bx}};
  wire [NumPorts*UserW-1:0] s_user = {NumPorts * UserW{1'bx}};
  wire [NumPorts*AtopW-1:0] s_atop = {NumPorts * AtopW{1'bx}};
  wire [NumPorts*PortDataW-1:0] s_wdata = {NumPorts * PortDataW{1'bx}};
  wire [NumPorts*PortDataW/8-1:0] s_wstrb = {NumPorts * PortDataW / 8{1'bx}};
  wire [NumPorts-1:0] s_wlast = {NumPorts{1'bx}};
  wire [MemIdW-1:0] m_id = {MemIdW{1'bx}};
  wire [1:0] m_resp = 2'bxx;
  wire [MemDataW-1:0] m_rdata = {MemDataW{1'bx}};
  wire m_rlast = 1'bx;
  wire [MemDataW/64-1:0] m_ruser = {MemDataW / 64{1'bx}};
  wire pwrite = 1'bx;
  wire [ApbAddrW-1:0] paddr = {ApbAddrW{1'bx}};
  wire [31:0] pwdata = 32'hxxxxxxxx;
  wire [3:0] pstrb = 4'bxxxx;
  wire [2:0] pprot = 3'bxxx;

  // Control outputs.
  wire [NumPorts-1:0] s_awready;
  wire [NumPorts-1:0] s_wready;
  wire [NumPorts-1:0] s_bvalid;
  wire [NumPorts-1:0] s_arready;
  wire [NumPorts-1:0] s_rvalid;
  wire m_awvalid;
  wire m_wvalid;
  wire m_bready;
  wire m_arvalid;
  wire m_rready;
  wire pready;
  wire irq_err;
  wire irq_maint;
  // Payload outputs, not checked.
  wire [NumPorts*IdW-1:0] s_bid;
  wire [NumPorts*2-1:0] s_bresp;
  wire [NumPorts*IdW-1:0] s_rid;
  wire [NumPorts*PortDataW-1:0] s_rdata;
  wire [NumPorts*2-1:0] s_rresp;
  wire [NumPorts-1:0] s_rlast;
  wire [MemIdW-1:0] m_awid;
  wire [AddrW-1:0] m_awaddr;
  wire [7:0] m_awlen;
  wire [2:0] m_awsize;
  wire [1:0] m_awburst;
  wire m_awlock;
  wire [3:0] m_awcache;
  wire [2:0] m_awprot;
  wire [3:0] m_awqos;
  wire [MemDataW-1:0] m_wdata;
  wire [MemDataW/8-1:0] m_wstrb;
  wire m_wlast;
  wire [MemDataW/64-1:0] m_wuser;
  wire [MemIdW-1:0] m_arid;
  wire [AddrW-1:0] m_araddr;
  wire [7:0] m_arlen;
  wire [2:0] m_arsize;
  wire [1:0] m_arburst;
  wire m_arlock;
  wire [3:0] m_arcache;
  wire [2:0] m_arprot;
  wire [3:0] m_arqos;
  wire [31:0] prdata;
  wire pslverr;

  axl_l2c u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_mode_i    (1'b0),
      .s_axi_awvalid_i(s_awvalid),
      .s_axi_awready_o(s_awready),
      .s_axi_awid_i   (s_id),
      .s_axi_awaddr_i (s_addr),
      .s_axi_awlen_i  (s_len),
      .s_axi_awsize_i (s_size),
      .s_axi_awburst_i(s_burst),
      .s_axi_awlock_i (s_lock),
      .s_axi_awcache_i(s_cache),
      .s_axi_awprot_i (s_prot),
      .s_axi_awqos_i  (s_qos),
      .s_axi_awuser_i (s_user),
      .s_axi_awatop_i (s_atop),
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
      .s_axi_arid_i   (s_id),
      .s_axi_araddr_i (s_addr),
      .s_axi_arlen_i  (s_len),
      .s_axi_arsize_i (s_size),
      .s_axi_arburst_i(s_burst),
      .s_axi_arlock_i (s_lock),
      .s_axi_arcache_i(s_cache),
      .s_axi_arprot_i (s_prot),
      .s_axi_arqos_i  (s_qos),
      .s_axi_aruser_i (s_user),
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
      .m_axi_bid_i    (m_id),
      .m_axi_bresp_i  (m_resp),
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
      .m_axi_rid_i    (m_id),
      .m_axi_rdata_i  (m_rdata),
      .m_axi_rresp_i  (m_resp),
      .m_axi_rlast_i  (m_rlast),
      .m_axi_ruser_i  (m_ruser),
      .pclk_i         (pclk),
      .presetn_i      (presetn),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_err_o      (irq_err),
      .irq_maint_o    (irq_maint)
  );

  // Clocks: clk 500 MHz, pclk 100 MHz with an unrelated phase.
  initial begin
    clk = 1'b0;
    forever #1.0 clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #3.7;
    forever #5.0 pclk = ~pclk;
  end

  // The checked outputs, one bit each, and their names (index 0 first).
  wire [NumCtl-1:0] ctl = {
    irq_maint,
    irq_err,
    pready,
    m_rready,
    m_arvalid,
    m_bready,
    m_wvalid,
    m_awvalid,
    s_rvalid,
    s_arready,
    s_bvalid,
    s_wready,
    s_awready
  };
  string ctl_name[NumCtl];

  initial begin
    for (int n = 0; n < NumPorts; n++) begin
      ctl_name[0*NumPorts+n] = $sformatf("s_axi_awready_o[%0d]", n);
      ctl_name[1*NumPorts+n] = $sformatf("s_axi_wready_o[%0d]", n);
      ctl_name[2*NumPorts+n] = $sformatf("s_axi_bvalid_o[%0d]", n);
      ctl_name[3*NumPorts+n] = $sformatf("s_axi_arready_o[%0d]", n);
      ctl_name[4*NumPorts+n] = $sformatf("s_axi_rvalid_o[%0d]", n);
    end
    ctl_name[5*NumPorts+0] = "m_axi_awvalid_o";
    ctl_name[5*NumPorts+1] = "m_axi_wvalid_o";
    ctl_name[5*NumPorts+2] = "m_axi_bready_o";
    ctl_name[5*NumPorts+3] = "m_axi_arvalid_o";
    ctl_name[5*NumPorts+4] = "m_axi_rready_o";
    ctl_name[5*NumPorts+5] = "pready_o";
    ctl_name[5*NumPorts+6] = "irq_err_o";
    ctl_name[5*NumPorts+7] = "irq_maint_o";
  end

  integer unknown_cycles[NumCtl];
  integer first_unknown [NumCtl];
  integer cycle;
  integer i;
  integer failed;

  initial begin
    rst_n = 1'b0;
    presetn = 1'b0;
    s_awvalid = '0;
    s_wvalid = '0;
    s_bready = '0;
    s_arvalid = '0;
    s_rready = '0;
    m_awready = 1'b0;
    m_wready = 1'b0;
    m_bvalid = 1'b0;
    m_arready = 1'b0;
    m_rvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    for (i = 0; i < NumCtl; i = i + 1) begin
      unknown_cycles[i] = 0;
      first_unknown[i]  = -1;
    end
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge pclk);
    presetn = 1'b1;
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #0.1;
      for (i = 0; i < NumCtl; i = i + 1) begin
        if (ctl[i] !== 1'b0 && ctl[i] !== 1'b1) begin
          if (first_unknown[i] < 0) first_unknown[i] = cycle;
          unknown_cycles[i] = unknown_cycles[i] + 1;
        end
      end
    end
    failed = 0;
    for (i = 0; i < NumCtl; i = i + 1) begin
      if (unknown_cycles[i] != 0) begin
        failed = failed + 1;
        $display("unknown after reset: %0s in %0d of %0d cycles, first in cycle %0d", ctl_name[i],
                 unknown_cycles[i], CheckCycles, first_unknown[i]);
      end
    end
    if (failed == 0) begin
      $display("XRESET PASSED: %0d control outputs known in each of %0d cycles after reset",
               NumCtl, CheckCycles);
    end else begin
      $display("XRESET FAILED: %0d of %0d control outputs unknown after reset", failed, NumCtl);
    end
    $finish;
  end

endmodule
