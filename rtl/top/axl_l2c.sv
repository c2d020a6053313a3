// Axial-L2C top level: a non-blocking, banked, write-back shared L2 cache.
//
// NumPorts AXI4 subordinate ports (with AMBA 5 atomics) feed one port front end each; the request
// crossbar hashes line requests onto NumBanks banks and returns their responses; NumMemPorts
// memory-side managers carry refills and write-backs to the AXI4 manager ports. The stream
// prefetcher and the maintenance engine are the crossbar's two further requesters. The register
// block runs its APB4 side on pclk_i and crosses into the clk_i domain. Latency, ordering and
// error rules are those of doc/architecture.rst; the port list is in doc/integration.rst.
// test_mode_i (scan) reaches every unit by port: it opens every clock gate and bypasses both
// reset synchronizers (doc/integration.rst, "Test and DFT").
// Unloaded read hit: 9 clk_i cycles from the AR handshake to the first R beat.
`include "axl_assert.svh"

module axl_l2c #(
    parameter  int unsigned NumPorts    = 4,              // AXI4 subordinate ports, 1 to 4
    parameter  int unsigned PortDataW   = 128,            // subordinate data width, 64 or 128
    parameter  int unsigned NumMemPorts = 2,              // AXI4 manager ports, 1 or 2
    parameter  int unsigned MemDataW    = 128,            // manager data width, 64 or 128
    parameter  int unsigned CacheBytes  = 1048576,        // capacity, 16 KiB to 1 MiB
    parameter  int unsigned NumBanks    = 4,              // banks, 1, 2 or 4
    parameter  int unsigned NumWays     = 16,             // ways, 4, 8 or 16
    parameter  int unsigned NumMshr     = 16,             // MSHRs per bank
    parameter  int unsigned NumWb       = 8,              // write-back buffer entries per bank
    parameter  int unsigned NumStreams  = 16,             // prefetch streams
    parameter  int unsigned PfBudget    = 64,             // prefetch line budget
    parameter  int unsigned NumParts    = 8,              // partitions
    // Derived; not to be overridden.
    localparam int unsigned PortStrbW   = PortDataW / 8,
    localparam int unsigned MemStrbW    = MemDataW / 8,
    localparam int unsigned MemPoisonW  = MemDataW / 64
) (
    // Core clock, reset and scan test mode (static; 0 in functional operation)
    input logic clk_i,  // cache clock
    input logic rst_ni,  // async, active low
    input logic test_mode_i,  // scan test mode: clock gates on, reset synchronizers bypassed
    // AXI4 subordinate ports: write address channel
    input logic [NumPorts-1:0] s_axi_awvalid_i,  // AW valid
    output logic [NumPorts-1:0] s_axi_awready_o,  // AW ready
    input logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_axi_awid_i,  // AW ID
    input logic [NumPorts-1:0][axl_pkg::AddrW-1:0] s_axi_awaddr_i,  // AW address
    input logic [NumPorts-1:0][7:0] s_axi_awlen_i,  // AW burst length - 1
    input logic [NumPorts-1:0][2:0] s_axi_awsize_i,  // AW log2 bytes/beat
    input logic [NumPorts-1:0][1:0] s_axi_awburst_i,  // AW burst type
    input logic [NumPorts-1:0] s_axi_awlock_i,  // AW exclusive
    input logic [NumPorts-1:0][3:0] s_axi_awcache_i,  // AW cache attributes
    input logic [NumPorts-1:0][2:0] s_axi_awprot_i,  // AW protection
    input logic [NumPorts-1:0][3:0] s_axi_awqos_i,  // AW QoS
    input logic [NumPorts-1:0][axl_pkg::UserW-1:0] s_axi_awuser_i,  // AW partition, hint
    input logic [NumPorts-1:0][axl_pkg::AtopW-1:0] s_axi_awatop_i,  // AW atomic type
    // AXI4 subordinate ports: write data channel
    input logic [NumPorts-1:0] s_axi_wvalid_i,  // W valid
    output logic [NumPorts-1:0] s_axi_wready_o,  // W ready
    input logic [NumPorts-1:0][PortDataW-1:0] s_axi_wdata_i,  // W data
    input logic [NumPorts-1:0][PortStrbW-1:0] s_axi_wstrb_i,  // W byte strobes
    input logic [NumPorts-1:0] s_axi_wlast_i,  // W last beat
    // AXI4 subordinate ports: write response channel
    output logic [NumPorts-1:0] s_axi_bvalid_o,  // B valid
    input logic [NumPorts-1:0] s_axi_bready_i,  // B ready
    output logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_axi_bid_o,  // B ID
    output logic [NumPorts-1:0][1:0] s_axi_bresp_o,  // B response
    // AXI4 subordinate ports: read address channel
    input logic [NumPorts-1:0] s_axi_arvalid_i,  // AR valid
    output logic [NumPorts-1:0] s_axi_arready_o,  // AR ready
    input logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_axi_arid_i,  // AR ID
    input logic [NumPorts-1:0][axl_pkg::AddrW-1:0] s_axi_araddr_i,  // AR address
    input logic [NumPorts-1:0][7:0] s_axi_arlen_i,  // AR burst length - 1
    input logic [NumPorts-1:0][2:0] s_axi_arsize_i,  // AR log2 bytes/beat
    input logic [NumPorts-1:0][1:0] s_axi_arburst_i,  // AR burst type
    input logic [NumPorts-1:0] s_axi_arlock_i,  // AR exclusive
    input logic [NumPorts-1:0][3:0] s_axi_arcache_i,  // AR cache attributes
    input logic [NumPorts-1:0][2:0] s_axi_arprot_i,  // AR protection
    input logic [NumPorts-1:0][3:0] s_axi_arqos_i,  // AR QoS
    input logic [NumPorts-1:0][axl_pkg::UserW-1:0] s_axi_aruser_i,  // AR partition, hint
    // AXI4 subordinate ports: read data channel
    output logic [NumPorts-1:0] s_axi_rvalid_o,  // R valid
    input logic [NumPorts-1:0] s_axi_rready_i,  // R ready
    output logic [NumPorts-1:0][axl_pkg::IdW-1:0] s_axi_rid_o,  // R ID
    output logic [NumPorts-1:0][PortDataW-1:0] s_axi_rdata_o,  // R data
    output logic [NumPorts-1:0][1:0] s_axi_rresp_o,  // R response
    output logic [NumPorts-1:0] s_axi_rlast_o,  // R last beat
    // AXI4 manager ports: write address channel
    output logic [NumMemPorts-1:0] m_axi_awvalid_o,  // AW valid
    input logic [NumMemPorts-1:0] m_axi_awready_i,  // AW ready
    output logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_awid_o,  // AW ID
    output logic [NumMemPorts-1:0][axl_pkg::AddrW-1:0] m_axi_awaddr_o,  // AW address
    output logic [NumMemPorts-1:0][7:0] m_axi_awlen_o,  // AW burst length - 1
    output logic [NumMemPorts-1:0][2:0] m_axi_awsize_o,  // AW log2 bytes/beat
    output logic [NumMemPorts-1:0][1:0] m_axi_awburst_o,  // AW burst type
    output logic [NumMemPorts-1:0] m_axi_awlock_o,  // AW exclusive (0)
    output logic [NumMemPorts-1:0][3:0] m_axi_awcache_o,  // AW cache attributes
    output logic [NumMemPorts-1:0][2:0] m_axi_awprot_o,  // AW protection
    output logic [NumMemPorts-1:0][3:0] m_axi_awqos_o,  // AW QoS
    // AXI4 manager ports: write data channel
    output logic [NumMemPorts-1:0] m_axi_wvalid_o,  // W valid
    input logic [NumMemPorts-1:0] m_axi_wready_i,  // W ready
    output logic [NumMemPorts-1:0][MemDataW-1:0] m_axi_wdata_o,  // W data
    output logic [NumMemPorts-1:0][MemStrbW-1:0] m_axi_wstrb_o,  // W byte strobes
    output logic [NumMemPorts-1:0] m_axi_wlast_o,  // W last beat
    output logic [NumMemPorts-1:0][MemPoisonW-1:0] m_axi_wuser_o,  // W poison per 64 bits
    // AXI4 manager ports: write response channel
    input logic [NumMemPorts-1:0] m_axi_bvalid_i,  // B valid
    output logic [NumMemPorts-1:0] m_axi_bready_o,  // B ready
    input logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_bid_i,  // B ID
    input logic [NumMemPorts-1:0][1:0] m_axi_bresp_i,  // B response
    // AXI4 manager ports: read address channel
    output logic [NumMemPorts-1:0] m_axi_arvalid_o,  // AR valid
    input logic [NumMemPorts-1:0] m_axi_arready_i,  // AR ready
    output logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_arid_o,  // AR ID
    output logic [NumMemPorts-1:0][axl_pkg::AddrW-1:0] m_axi_araddr_o,  // AR address
    output logic [NumMemPorts-1:0][7:0] m_axi_arlen_o,  // AR burst length - 1
    output logic [NumMemPorts-1:0][2:0] m_axi_arsize_o,  // AR log2 bytes/beat
    output logic [NumMemPorts-1:0][1:0] m_axi_arburst_o,  // AR burst type
    output logic [NumMemPorts-1:0] m_axi_arlock_o,  // AR exclusive (0)
    output logic [NumMemPorts-1:0][3:0] m_axi_arcache_o,  // AR cache attributes
    output logic [NumMemPorts-1:0][2:0] m_axi_arprot_o,  // AR protection
    output logic [NumMemPorts-1:0][3:0] m_axi_arqos_o,  // AR QoS
    // AXI4 manager ports: read data channel
    input logic [NumMemPorts-1:0] m_axi_rvalid_i,  // R valid
    output logic [NumMemPorts-1:0] m_axi_rready_o,  // R ready
    input logic [NumMemPorts-1:0][axl_pkg::MemIdW-1:0] m_axi_rid_i,  // R ID
    input logic [NumMemPorts-1:0][MemDataW-1:0] m_axi_rdata_i,  // R data
    input logic [NumMemPorts-1:0][1:0] m_axi_rresp_i,  // R response
    input logic [NumMemPorts-1:0] m_axi_rlast_i,  // R last beat
    input logic [NumMemPorts-1:0][MemPoisonW-1:0] m_axi_ruser_i,  // R poison per 64 bits
    // APB4 register port (pclk_i domain)
    input logic pclk_i,  // APB clock
    input logic presetn_i,  // APB reset, active low
    input logic psel_i,  // select
    input logic penable_i,  // access phase
    input logic pwrite_i,  // write
    input logic [axl_pkg::ApbAddrW-1:0] paddr_i,  // byte address
    input logic [31:0] pwdata_i,  // write data
    input logic [3:0] pstrb_i,  // write strobes
    input logic [2:0] pprot_i,  // protection
    output logic [31:0] prdata_o,  // read data
    output logic pready_o,  // ready
    output logic pslverr_o,  // error
    // Interrupts (level, clk_i domain)
    output logic irq_err_o,  // error log
    output logic irq_maint_o  // maintenance done
);

  import axl_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks: each rule names its parameter. They are the only checks an illegal
  // parameter set meets: when one fails, the units are built with a legal stand-in
  // configuration (below), so that no unit check and no elaboration error of a unit follows the
  // named message (doc/integration.rst, "Parameters").
  // ---------------------------------------------------------------------------------------------
  localparam bit OkNumPorts = NumPorts >= 1 && NumPorts <= MaxPorts;
  localparam bit OkPortDataW = PortDataW == 64 || PortDataW == 128;
  localparam bit OkNumMemPorts = NumMemPorts == 1 || NumMemPorts == 2;
  localparam bit OkMemDataW = MemDataW == 64 || MemDataW == 128;
  localparam bit OkCacheBytes = is_pow2(CacheBytes) && CacheBytes >= 16384 && CacheBytes <= 1048576;
  localparam bit OkNumBanks = NumBanks == 1 || NumBanks == 2 || NumBanks == 4;
  localparam bit OkMemVsBanks = NumMemPorts <= NumBanks;
  localparam bit OkNumWays = NumWays == 4 || NumWays == 8 || NumWays == 16;
  // Evaluated only on legal banks and ways (no division by zero); judged with them.
  localparam bit OkSets = !(OkNumBanks && OkNumWays) ||
      (CacheBytes / (LineBytes * NumBanks * NumWays)) >= 16;
  localparam bit OkNumMshr = NumMshr >= 2 && NumMshr <= MaxMshr;
  localparam bit OkNumWb = NumWb >= 2 && NumWb <= MaxWb;
  localparam bit OkNumStreams = NumStreams >= 1 && NumStreams <= 16;
  localparam bit OkPfBudget = PfBudget >= 1 && PfBudget <= 64;
  localparam bit OkPfBudgetStreams = PfBudget >= NumStreams;
  localparam bit OkNumParts = NumParts >= 1 && NumParts <= MaxParts && NumParts <= NumWays;
  localparam bit ParamsOk = OkNumPorts && OkPortDataW && OkNumMemPorts && OkMemDataW &&
      OkCacheBytes && OkNumBanks && OkMemVsBanks && OkNumWays && OkSets && OkNumMshr && OkNumWb &&
      OkNumStreams && OkPfBudget && OkPfBudgetStreams && OkNumParts;

  `AXL_ELAB_CHECK(gen_chk_num_ports, OkNumPorts, "NumPorts must be 1 to 4")
  `AXL_ELAB_CHECK(gen_chk_port_data_w, OkPortDataW, "PortDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_num_mem_ports, OkNumMemPorts, "NumMemPorts must be 1 or 2")
  `AXL_ELAB_CHECK(gen_chk_mem_data_w, OkMemDataW, "MemDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_cache_bytes, OkCacheBytes,
                  "CacheBytes must be a power of two from 16 KiB to 1 MiB")
  `AXL_ELAB_CHECK(gen_chk_num_banks, OkNumBanks, "NumBanks must be 1, 2 or 4")
  `AXL_ELAB_CHECK(gen_chk_mem_vs_banks, OkMemVsBanks, "NumMemPorts must not exceed NumBanks")
  `AXL_ELAB_CHECK(gen_chk_num_ways, OkNumWays, "NumWays must be 4, 8 or 16")
  `AXL_ELAB_CHECK(gen_chk_sets, OkSets,
                  "CacheBytes / (64 * NumBanks * NumWays) must give at least 16 sets")
  `AXL_ELAB_CHECK(gen_chk_num_mshr, OkNumMshr, "NumMshr must be 2 to 16")
  `AXL_ELAB_CHECK(gen_chk_num_wb, OkNumWb, "NumWb must be 2 to 8")
  `AXL_ELAB_CHECK(gen_chk_num_streams, OkNumStreams, "NumStreams must be 1 to 16")
  `AXL_ELAB_CHECK(gen_chk_pf_budget, OkPfBudget, "PfBudget must be 1 to 64")
  `AXL_ELAB_CHECK(gen_chk_pf_budget_streams, OkPfBudgetStreams,
                  "PfBudget must be at least NumStreams (one line per stream)")
  `AXL_ELAB_CHECK(gen_chk_num_parts, OkNumParts, "NumParts must be 1 to 8 and not exceed NumWays")

  // Nearest legal value of a parameter that must lie in [lo, hi].
  function automatic int unsigned clamp(int unsigned v, int unsigned lo, int unsigned hi);
    return (v < lo) ? lo : ((v > hi) ? hi : v);
  endfunction

  // Stand-in configuration, built only when a check above fails: each parameter at its nearest
  // legal value (widths 64 or 128, banks and ways the next legal count, capacity within 16 KiB
  // to 1 MiB, two streams at least: the prefetcher's stream arbiter draws a slang warning on
  // one), then the cross rules met by raising NumBanks to NumMemPorts, CacheBytes to 16 sets per
  // bank, PfBudget to NumStreams and lowering NumParts to NumWays. The port counts and widths
  // stay those of the parameters where they are legal, so the ports connect unchanged.
  function automatic axl_cfg_t cfg_standin();
    int unsigned ports;
    int unsigned port_w;
    int unsigned mem_ports;
    int unsigned mem_w;
    int unsigned bytes;
    int unsigned banks;
    int unsigned ways;
    int unsigned mshrs;
    int unsigned wbs;
    int unsigned streams;
    int unsigned budget;
    int unsigned parts;
    ports = clamp(NumPorts, 1, MaxPorts);
    port_w = (PortDataW > 64) ? 128 : 64;
    mem_ports = clamp(NumMemPorts, 1, 2);
    mem_w = (MemDataW > 64) ? 128 : 64;
    banks = (NumBanks <= 1) ? 1 : ((NumBanks == 2) ? 2 : 4);
    banks = (banks < mem_ports) ? mem_ports : banks;
    ways = (NumWays <= 4) ? 4 : ((NumWays <= 8) ? 8 : 16);
    bytes = is_pow2(CacheBytes) ? clamp(CacheBytes, 16384, 1048576) : 1048576;
    bytes = (bytes < LineBytes * banks * ways * 16) ? LineBytes * banks * ways * 16 : bytes;
    mshrs = clamp(NumMshr, 2, MaxMshr);
    wbs = clamp(NumWb, 2, MaxWb);
    streams = clamp(NumStreams, 2, 16);
    budget = clamp(PfBudget, streams, 64);
    parts = clamp(NumParts, 1, (ways < MaxParts) ? ways : MaxParts);
    return cfg_build(
        ports, port_w, mem_ports, mem_w, bytes, banks, ways, mshrs, wbs, streams, budget, parts
    );
  endfunction

  // The configuration of every unit: the parameters, or the stand-in after a failed check.
  localparam axl_cfg_t Cfg = ParamsOk ? cfg_build(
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
  ) : cfg_standin();
  // Ports, banks and manager ports built: the parameters', or the stand-in's.
  localparam int unsigned BuiltPorts = Cfg.NumPorts;
  localparam int unsigned BuiltBanks = Cfg.NumBanks;
  localparam int unsigned BuiltMemPorts = Cfg.NumMemPorts;
  localparam int unsigned NumReq = BuiltPorts + NumAuxSrc;  // ports, prefetcher, maintenance
  localparam int unsigned ReqPf = BuiltPorts;  // crossbar index of the prefetcher
  localparam int unsigned ReqMaint = BuiltPorts + 1;  // crossbar index of the maintenance engine
  localparam int unsigned BanksPerMem = BuiltBanks / BuiltMemPorts;

  // Backstop: a legal parameter set that the package's rules still reject (a rule missing above).
  `AXL_ELAB_CHECK(gen_chk_legal, !ParamsOk || cfg_legal(Cfg),
                  "configuration rejected by axl_pkg::cfg_legal")

  // ---------------------------------------------------------------------------------------------
  // Reset synchronizer of the core domain: asynchronous assertion, synchronous deassertion. The
  // APB reset is synchronized once, inside the register block, on pclk_i.
  // ---------------------------------------------------------------------------------------------
  logic rst_n;  // core reset, deasserted synchronously to clk_i

  axl_rst_sync u_rst_sync_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------------
  axl_csr_t                         csr;
  logic            [BuiltBanks-1:0] bank_err_valid;
  axl_err_rec_t    [BuiltBanks-1:0] bank_err;
  logic            [BuiltBanks-1:0] bank_idle;
  logic                             mnt_cmd_valid;
  logic                             mnt_cmd_ready;
  axl_mnt_cmd_t                     mnt_cmd;
  logic                             mnt_done;
  logic                             mnt_busy;
  axl_mnt_status_t                  mnt_status;
  axl_mnt_range_t                   mnt_range;  // range of a filtered range walk, to every bank
  // Error injection (register block -> every bank) and performance events (banks and prefetcher
  // -> register block counters).
  axl_inj_t                         inj;
  logic            [BuiltBanks-1:0] bank_inj_done;
  axl_pmu_evt_t    [BuiltBanks-1:0] bank_pmu_evt;
  logic                             pf_pmu_issued;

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
      .rst_ni         (rst_n),
      .test_mode_i    (test_mode_i),
      .csr_o          (csr),
      .err_valid_i    (bank_err_valid),
      .err_i          (bank_err),
      .inj_o          (inj),
      .inj_done_i     (bank_inj_done),
      .pmu_evt_i      (bank_pmu_evt),
      .pmu_pf_issued_i(pf_pmu_issued),
      .mnt_cmd_valid_o(mnt_cmd_valid),
      .mnt_cmd_ready_i(mnt_cmd_ready),
      .mnt_cmd_o      (mnt_cmd),
      .mnt_done_i     (mnt_done),
      .mnt_status_i   (mnt_status),
      .mnt_busy_i     (mnt_busy),
      .idle_i         (bank_idle),
      .irq_err_o      (irq_err_o),
      .irq_maint_o    (irq_maint_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Port front ends
  // ---------------------------------------------------------------------------------------------
  logic     [NumReq-1:0] xreq_valid;
  logic     [NumReq-1:0] xreq_ready;
  axl_req_t [NumReq-1:0] xreq;
  logic     [NumReq-1:0] xrsp_valid;
  logic     [NumReq-1:0] xrsp_ready;
  axl_rsp_t [NumReq-1:0] xrsp;


  for (genvar p = 0; p < BuiltPorts; p++) begin : gen_port
    axl_ax_t     aw;
    axl_ax_t     ar;
    axl_b_t      b;
    axl_r_meta_t r;
    // AxUSER passes as the requester drives it; the front end applies PORT_USERn.

    assign aw = '{
            id: s_axi_awid_i[p],
            addr: s_axi_awaddr_i[p],
            len: s_axi_awlen_i[p],
            size: s_axi_awsize_i[p],
            burst: axl_burst_e'(s_axi_awburst_i[p]),
            lock: s_axi_awlock_i[p],
            cache: s_axi_awcache_i[p],
            prot: s_axi_awprot_i[p],
            qos: s_axi_awqos_i[p],
            user: s_axi_awuser_i[p],
            atop: s_axi_awatop_i[p]
        };

    assign ar = '{
            id: s_axi_arid_i[p],
            addr: s_axi_araddr_i[p],
            len: s_axi_arlen_i[p],
            size: s_axi_arsize_i[p],
            burst: axl_burst_e'(s_axi_arburst_i[p]),
            lock: s_axi_arlock_i[p],
            cache: s_axi_arcache_i[p],
            prot: s_axi_arprot_i[p],
            qos: s_axi_arqos_i[p],
            user: s_axi_aruser_i[p],
            atop: '0
        };

    axl_port_fe #(
        .Cfg    (Cfg),
        .PortIdx(p)
    ) u_fe (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .test_mode_i(test_mode_i),
        .aw_valid_i (s_axi_awvalid_i[p]),
        .aw_ready_o (s_axi_awready_o[p]),
        .aw_i       (aw),
        .w_valid_i  (s_axi_wvalid_i[p]),
        .w_ready_o  (s_axi_wready_o[p]),
        .w_data_i   (s_axi_wdata_i[p]),
        .w_strb_i   (s_axi_wstrb_i[p]),
        .w_last_i   (s_axi_wlast_i[p]),
        .b_valid_o  (s_axi_bvalid_o[p]),
        .b_ready_i  (s_axi_bready_i[p]),
        .b_o        (b),
        .ar_valid_i (s_axi_arvalid_i[p]),
        .ar_ready_o (s_axi_arready_o[p]),
        .ar_i       (ar),
        .r_valid_o  (s_axi_rvalid_o[p]),
        .r_ready_i  (s_axi_rready_i[p]),
        .r_data_o   (s_axi_rdata_o[p]),
        .r_o        (r),
        .req_valid_o(xreq_valid[p]),
        .req_ready_i(xreq_ready[p]),
        .req_o      (xreq[p]),
        .rsp_valid_i(xrsp_valid[p]),
        .rsp_ready_o(xrsp_ready[p]),
        .rsp_i      (xrsp[p]),
        .csr_i      (csr)
    );

    assign s_axi_bid_o[p]   = b.id;
    assign s_axi_bresp_o[p] = b.resp;
    assign s_axi_rid_o[p]   = r.id;
    assign s_axi_rresp_o[p] = r.resp;
    assign s_axi_rlast_o[p] = r.last;
  end

  // ---------------------------------------------------------------------------------------------
  // Stream prefetcher: trained by the banks' events, requester ReqPf of the crossbar
  // ---------------------------------------------------------------------------------------------
  logic          [BuiltBanks-1:0]             pf_evt_valid;
  axl_pf_event_t [BuiltBanks-1:0]             pf_evt;
  logic          [BuiltBanks-1:0][MshrIdxW:0] mshr_free;

  axl_pf #(
      .Cfg(Cfg)
  ) u_pf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .test_mode_i    (test_mode_i),
      .csr_i          (csr),
      .evt_valid_i    (pf_evt_valid),
      .evt_i          (pf_evt),
      .mshr_free_i    (mshr_free),
      .req_valid_o    (xreq_valid[ReqPf]),
      .req_ready_i    (xreq_ready[ReqPf]),
      .req_o          (xreq[ReqPf]),
      .rsp_valid_i    (xrsp_valid[ReqPf]),
      .rsp_ready_o    (xrsp_ready[ReqPf]),
      .rsp_i          (xrsp[ReqPf]),
      .pmu_pf_issued_o(pf_pmu_issued)
  );

  // ---------------------------------------------------------------------------------------------
  // Maintenance engine: commands from the register block, requester ReqMaint of the crossbar
  // ---------------------------------------------------------------------------------------------
  axl_maint #(
      .Cfg(Cfg)
  ) u_maint (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode_i),
      .csr_i      (csr),
      .cmd_valid_i(mnt_cmd_valid),
      .cmd_ready_o(mnt_cmd_ready),
      .cmd_i      (mnt_cmd),
      .done_o     (mnt_done),
      .status_o   (mnt_status),
      .busy_o     (mnt_busy),
      .mnt_range_o(mnt_range),
      .req_valid_o(xreq_valid[ReqMaint]),
      .req_ready_i(xreq_ready[ReqMaint]),
      .req_o      (xreq[ReqMaint]),
      .rsp_valid_i(xrsp_valid[ReqMaint]),
      .rsp_ready_o(xrsp_ready[ReqMaint]),
      .rsp_i      (xrsp[ReqMaint])
  );

  // ---------------------------------------------------------------------------------------------
  // Request crossbar
  // ---------------------------------------------------------------------------------------------
  logic     [BuiltBanks-1:0] breq_valid;
  logic     [BuiltBanks-1:0] breq_ready;
  axl_req_t [BuiltBanks-1:0] breq;
  logic     [BuiltBanks-1:0] brsp_valid;
  logic     [BuiltBanks-1:0] brsp_ready;
  axl_rsp_t [BuiltBanks-1:0] brsp;

  axl_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .test_mode_i     (test_mode_i),
      .csr_i           (csr),
      .req_valid_i     (xreq_valid),
      .req_ready_o     (xreq_ready),
      .req_i           (xreq),
      .rsp_valid_o     (xrsp_valid),
      .rsp_ready_i     (xrsp_ready),
      .rsp_o           (xrsp),
      .bank_req_valid_o(breq_valid),
      .bank_req_ready_i(breq_ready),
      .bank_req_o      (breq),
      .bank_rsp_valid_i(brsp_valid),
      .bank_rsp_ready_o(brsp_ready),
      .bank_rsp_i      (brsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  logic            [BuiltBanks-1:0] refill_valid;
  logic            [BuiltBanks-1:0] refill_ready;
  axl_refill_req_t [BuiltBanks-1:0] refill;
  logic            [BuiltBanks-1:0] fill_beat_valid;
  axl_fill_beat_t  [BuiltBanks-1:0] fill_beat;
  logic            [BuiltBanks-1:0] wb_valid;
  logic            [BuiltBanks-1:0] wb_ready;
  axl_wb_req_t     [BuiltBanks-1:0] wb;
  logic            [BuiltBanks-1:0] wb_ack_valid;
  axl_wb_ack_t     [BuiltBanks-1:0] wb_ack;

  for (genvar k = 0; k < BuiltBanks; k++) begin : gen_bank
    axl_bank #(
        .Cfg    (Cfg),
        .BankIdx(k)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .test_mode_i      (test_mode_i),
        .csr_i            (csr),
        .mnt_range_i      (mnt_range),
        .req_valid_i      (breq_valid[k]),
        .req_ready_o      (breq_ready[k]),
        .req_i            (breq[k]),
        .rsp_valid_o      (brsp_valid[k]),
        .rsp_ready_i      (brsp_ready[k]),
        .rsp_o            (brsp[k]),
        .refill_valid_o   (refill_valid[k]),
        .refill_ready_i   (refill_ready[k]),
        .refill_o         (refill[k]),
        .fill_beat_valid_i(fill_beat_valid[k]),
        .fill_beat_i      (fill_beat[k]),
        .wb_valid_o       (wb_valid[k]),
        .wb_ready_i       (wb_ready[k]),
        .wb_o             (wb[k]),
        .wb_ack_valid_i   (wb_ack_valid[k]),
        .wb_ack_i         (wb_ack[k]),
        .pf_evt_valid_o   (pf_evt_valid[k]),
        .pf_evt_o         (pf_evt[k]),
        .mshr_free_o      (mshr_free[k]),
        .pmu_evt_o        (bank_pmu_evt[k]),
        .err_valid_o      (bank_err_valid[k]),
        .err_o            (bank_err[k]),
        .inj_i            (inj),
        .inj_done_o       (bank_inj_done[k]),
        .idle_o           (bank_idle[k])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Memory-side managers: manager port m serves the banks k with k mod NumMemPorts == m
  // ---------------------------------------------------------------------------------------------
  for (genvar m = 0; m < BuiltMemPorts; m++) begin : gen_mem
    logic            [BanksPerMem-1:0] mm_refill_valid;
    logic            [BanksPerMem-1:0] mm_refill_ready;
    axl_refill_req_t [BanksPerMem-1:0] mm_refill;
    logic            [BanksPerMem-1:0] mm_fill_beat_valid;
    axl_fill_beat_t  [BanksPerMem-1:0] mm_fill_beat;
    logic            [BanksPerMem-1:0] mm_wb_valid;
    logic            [BanksPerMem-1:0] mm_wb_ready;
    axl_wb_req_t     [BanksPerMem-1:0] mm_wb;
    logic            [BanksPerMem-1:0] mm_wb_ack_valid;
    axl_wb_ack_t     [BanksPerMem-1:0] mm_wb_ack;
    // The manager ports carry no AxUSER and no AWATOP: downstream traffic is plain line reads
    // and writes, so those fields of the manager's records are not brought out.
    /* verilator lint_off UNUSEDSIGNAL */
    axl_ax_t                           aw;
    axl_ax_t                           ar;
    /* verilator lint_on UNUSEDSIGNAL */
    axl_b_t                            b;
    axl_r_meta_t                       r;

    for (genvar j = 0; j < BanksPerMem; j++) begin : gen_bank_if
      localparam int unsigned K = j * BuiltMemPorts + m;  // bank served by local interface j
      assign mm_refill_valid[j] = refill_valid[K];
      assign refill_ready[K]    = mm_refill_ready[j];
      assign mm_refill[j]       = refill[K];
      assign fill_beat_valid[K] = mm_fill_beat_valid[j];
      assign fill_beat[K]       = mm_fill_beat[j];
      assign mm_wb_valid[j]     = wb_valid[K];
      assign wb_ready[K]        = mm_wb_ready[j];
      assign mm_wb[j]           = wb[K];
      assign wb_ack_valid[K]    = mm_wb_ack_valid[j];
      assign wb_ack[K]          = mm_wb_ack[j];
    end

    assign b = '{id: m_axi_bid_i[m], resp: axl_resp_e'(m_axi_bresp_i[m])};
    assign r = '{id: m_axi_rid_i[m], resp: axl_resp_e'(m_axi_rresp_i[m]), last: m_axi_rlast_i[m]};

    axl_mem_mgr #(
        .Cfg   (Cfg),
        .MemIdx(m)
    ) u_mem_mgr (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .test_mode_i      (test_mode_i),
        .csr_i            (csr),
        .refill_valid_i   (mm_refill_valid),
        .refill_ready_o   (mm_refill_ready),
        .refill_i         (mm_refill),
        .fill_beat_valid_o(mm_fill_beat_valid),
        .fill_beat_o      (mm_fill_beat),
        .wb_valid_i       (mm_wb_valid),
        .wb_ready_o       (mm_wb_ready),
        .wb_i             (mm_wb),
        .wb_ack_valid_o   (mm_wb_ack_valid),
        .wb_ack_o         (mm_wb_ack),
        .aw_valid_o       (m_axi_awvalid_o[m]),
        .aw_ready_i       (m_axi_awready_i[m]),
        .aw_o             (aw),
        .w_valid_o        (m_axi_wvalid_o[m]),
        .w_ready_i        (m_axi_wready_i[m]),
        .w_data_o         (m_axi_wdata_o[m]),
        .w_strb_o         (m_axi_wstrb_o[m]),
        .w_poison_o       (m_axi_wuser_o[m]),
        .w_last_o         (m_axi_wlast_o[m]),
        .b_valid_i        (m_axi_bvalid_i[m]),
        .b_ready_o        (m_axi_bready_o[m]),
        .b_i              (b),
        .ar_valid_o       (m_axi_arvalid_o[m]),
        .ar_ready_i       (m_axi_arready_i[m]),
        .ar_o             (ar),
        .r_valid_i        (m_axi_rvalid_i[m]),
        .r_ready_o        (m_axi_rready_o[m]),
        .r_data_i         (m_axi_rdata_i[m]),
        .r_i              (r),
        .r_poison_i       (m_axi_ruser_i[m])
    );

    assign m_axi_awid_o[m]    = aw.id;
    assign m_axi_awaddr_o[m]  = aw.addr;
    assign m_axi_awlen_o[m]   = aw.len;
    assign m_axi_awsize_o[m]  = aw.size;
    assign m_axi_awburst_o[m] = aw.burst;
    assign m_axi_awlock_o[m]  = aw.lock;
    assign m_axi_awcache_o[m] = aw.cache;
    assign m_axi_awprot_o[m]  = aw.prot;
    assign m_axi_awqos_o[m]   = aw.qos;
    assign m_axi_arid_o[m]    = ar.id;
    assign m_axi_araddr_o[m]  = ar.addr;
    assign m_axi_arlen_o[m]   = ar.len;
    assign m_axi_arsize_o[m]  = ar.size;
    assign m_axi_arburst_o[m] = ar.burst;
    assign m_axi_arlock_o[m]  = ar.lock;
    assign m_axi_arcache_o[m] = ar.cache;
    assign m_axi_arprot_o[m]  = ar.prot;
    assign m_axi_arqos_o[m]   = ar.qos;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ASSERT_KNOWN(a_irq_known, {irq_err_o, irq_maint_o}, clk_i, rst_n)
  `AXL_ASSERT(a_inj_bank, inj.valid |-> 32'(inj.bank) < BuiltBanks, clk_i, rst_n)
  `AXL_ASSERT_KNOWN(a_s_ready_known, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o}, clk_i,
                    rst_n)
  `AXL_ASSERT_KNOWN(a_s_valid_known, {s_axi_bvalid_o, s_axi_rvalid_o}, clk_i, rst_n)
  `AXL_ASSERT_KNOWN(a_m_valid_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o}, clk_i,
                    rst_n)

endmodule
