// Configuration registers of the register file: ID, VERSION, CONFIG0/1, CTRL, SCRUB_INTERVAL,
// HASH_MASK0/1, PORT_WEIGHT, SPM_BASE_LO/HI, PF_CTRL, PF_DEPTH, WB_ATTR, PART_WAYS0..7 and
// PORT_USER0..3, and the fields of csr_o they drive (every field but spm_ways, which the
// maintenance module drives).
//
// Access: acc_i is the access executing this cycle; ans_o answers whether the word is one of
// these registers, its read value and whether a write is refused (doc/registers.rst, "Access
// rules and errors"). wr_ok_i is the file's write enable (access executes, is a write, and
// answers no PSLVERR); a register loads in that cycle and its csr_o field changes one cycle
// later. Fields the configuration does not have read zero and ignore writes.
// Handshakes: none. part_wr_o is a one-cycle strobe: a partition mask was written.
`include "axl_assert.svh"

module axl_regs_cfg #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway
) (
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low
    // Access from the register file
    input axl_regs_pkg::axl_regs_acc_t acc_i,  // access executing this cycle
    input logic wr_ok_i,  // the write takes effect
    output axl_regs_pkg::axl_regs_ans_t ans_o,  // answer to the access
    // Scratchpad state from the maintenance module
    input logic [axl_pkg::MaxWays-1:0] spm_ways_i,  // SPM_WAYS as written (drained or not)
    input logic spm_drain_i,  // a scratchpad split change is in progress
    // To the maintenance module
    output logic [axl_pkg::MaxWays-1:0] part_union_o,  // ways of every partition
    output logic part_wr_o,  // a partition mask of the configuration was written
    // Configuration to the units (csr_o.spm_ways is not driven here)
    output axl_pkg::axl_csr_t csr_o  // register values
);

  import axl_regs_pkg::*;
  import axl_regs_map_pkg::*;

  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned NumParts = Cfg.NumParts;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned MaxWays = axl_pkg::MaxWays;
  localparam int unsigned MaxParts = axl_pkg::MaxParts;
  localparam int unsigned MaxPorts = axl_pkg::MaxPorts;
  localparam int unsigned AddrW = axl_pkg::AddrW;
  localparam int unsigned PartIdxW = $clog2(RegPartWaysNum);
  localparam int unsigned PortIdxW = $clog2(RegPortUserNum);
  localparam int unsigned SpmAlignW = $clog2(Cfg.CacheBytes);  // SPM_BASE alignment
  localparam int unsigned SetsLog2 = $clog2(axl_pkg::cfg_sets(Cfg));
  localparam int unsigned CacheKibLog2 = $clog2(Cfg.CacheBytes / 1024);

  localparam logic [MaxWays-1:0] WayMask = MaxWays'((33'(1) << NumWays) - 33'(1));
  localparam logic [MaxParts-1:0] PartMask = MaxParts'((9'(1) << NumParts) - 9'(1));
  localparam logic [1:0] HashUsed = {NumBanks == 4, NumBanks >= 2};
  localparam logic [AddrW-1:0] SpmBaseMask = ~AddrW'((41'(1) << SpmAlignW) - 41'(1));
  localparam logic [AddrW-1:0] SpmBaseReset = SpmBaseMask;  // top of the address space
  localparam logic [PfCtrlStreamsW-1:0] StreamsReset = PfCtrlStreamsW'(Cfg.NumStreams);
  // Prefetches may hold all but NumMshr / 16 MSHRs of a bank (at least one stays for demand).
  localparam logic [PfCtrlMshrReserveW-1:0] ReserveReset =
      PfCtrlMshrReserveW'((Cfg.NumMshr >= 32) ? (Cfg.NumMshr / 16) : 1);
  localparam logic [PfDepthBudgetW-1:0] BudgetReset = PfDepthBudgetW'(Cfg.PfBudget);

  function automatic logic [RegW-1:0] config0_value();
    logic [RegW-1:0] v;
    v = '0;
    v[Config0NumPortsLsb+:Config0NumPortsW] = Config0NumPortsW'(NumPorts);
    v[Config0NumBanksLsb+:Config0NumBanksW] = Config0NumBanksW'(NumBanks);
    v[Config0NumWaysLsb+:Config0NumWaysW] = Config0NumWaysW'(NumWays);
    v[Config0NumPartsLsb+:Config0NumPartsW] = Config0NumPartsW'(NumParts);
    v[Config0SetsLog2Lsb+:Config0SetsLog2W] = Config0SetsLog2W'(SetsLog2);
    v[Config0CacheKibLog2Lsb+:Config0CacheKibLog2W] = Config0CacheKibLog2W'(CacheKibLog2);
    return v;
  endfunction

  function automatic logic [RegW-1:0] config1_value();
    logic [RegW-1:0] v;
    v = '0;
    v[Config1NumMshrLsb+:Config1NumMshrW] = Config1NumMshrW'(Cfg.NumMshr);
    v[Config1NumWbLsb+:Config1NumWbW] = Config1NumWbW'(Cfg.NumWb);
    v[Config1NumStreamsLsb+:Config1NumStreamsW] = Config1NumStreamsW'(Cfg.NumStreams);
    v[Config1PfBudgetLsb+:Config1PfBudgetW] = Config1PfBudgetW'(Cfg.PfBudget);
    v[Config1NumMemPortsLsb+:Config1NumMemPortsW] = Config1NumMemPortsW'(Cfg.NumMemPorts);
    v[Config1PortWidthLsb+:Config1PortWidthW] = (Cfg.PortDataW == 128) ? 2'd1 : 2'd0;
    v[Config1MemWidthLsb+:Config1MemWidthW] = (Cfg.MemDataW == 128) ? 2'd1 : 2'd0;
    return v;
  endfunction

  localparam logic [RegW-1:0] Config0Value = config0_value();
  localparam logic [RegW-1:0] Config1Value = config1_value();

  // Field widths of the generated map that must equal the axl_csr_t fields they drive.
  localparam bit PfFieldsMatch = (PfCtrlPartEnableW == MaxParts) && (PfDepthBudgetW == 7) &&
      (PfDepthMaxDepthW == 7) && (PfCtrlStreamsW == 5) && (PfCtrlMshrReserveW == 5);
  localparam bit UserFieldsMatch = (RegPortUserNum == MaxPorts) && (RegPortUserStride == 1) &&
      (PortUserPartW == axl_pkg::PartW) &&
      (PortUserHintW == unsigned'($bits(
      axl_pkg::axl_pf_hint_e
  )));

  // ---------------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------------
  logic part_sel;  // the word is one of PART_WAYS0..7
  logic [PartIdxW-1:0] part_idx;
  logic user_sel;  // the word is one of PORT_USER0..3
  logic [PortIdxW-1:0] user_idx;
  logic [RegW-1:0] rd_value;
  logic [RegW-1:0] wr_value;  // register value after the write
  logic [MaxWays-1:0] wr_ways;  // written way mask, configuration ways only
  logic [PfCtrlStreamsW-1:0] wr_streams;
  logic [PfCtrlMshrReserveW-1:0] wr_reserve;
  logic [PfDepthMaxDepthW-1:0] wr_depth;
  logic [PfDepthBudgetW-1:0] wr_budget;
  logic sel;
  logic ro;
  logic err;

  logic we_ctrl;
  logic we_scrub;
  logic [1:0] we_hash;
  logic we_weight;
  logic we_spm_lo;
  logic we_spm_hi;
  logic we_pf_ctrl;
  logic we_pf_depth;
  logic we_wb_attr;
  logic [MaxParts-1:0] we_part;
  logic [NumPorts-1:0] we_user;

  logic pf_enable_q;
  logic scrub_enable_q;
  logic [ScrubIntervalIntervalW-1:0] scrub_interval_q;
  logic [1:0][31:0] hash_mask_q;
  logic [MaxPorts-1:0][PortWeightW-1:0] port_weight_q;
  logic [AddrW-1:0] spm_base_q;
  logic [MaxParts-1:0] pf_part_enable_q;
  logic [PfCtrlStreamsW-1:0] pf_streams_q;
  logic [PfCtrlMshrReserveW-1:0] pf_reserve_q;
  logic [PfDepthMaxDepthW-1:0] pf_depth_q;
  logic [PfDepthBudgetW-1:0] pf_budget_q;
  logic [WbAttrQosW-1:0] wb_qos_q;
  logic [WbAttrProtW-1:0] wb_prot_q;
  logic [MaxParts-1:0][MaxWays-1:0] part_ways_q;
  axl_pkg::axl_port_user_t [MaxPorts-1:0] port_user_q;
  axl_pkg::axl_port_user_t wr_user;  // written PORT_USER fields

  // ---------------------------------------------------------------------------------------------
  // Decode and read values
  // ---------------------------------------------------------------------------------------------
  assign part_sel = (acc_i.word[WordW-1:PartIdxW] == RegPartWays[WordW-1:PartIdxW]);
  assign part_idx = acc_i.word[PartIdxW-1:0];
  assign user_sel = (acc_i.word[WordW-1:PortIdxW] == RegPortUser[WordW-1:PortIdxW]);
  assign user_idx = acc_i.word[PortIdxW-1:0];

  always_comb begin : p_read
    rd_value = '0;
    sel      = 1'b1;
    ro       = 1'b0;
    case (acc_i.word)
      RegId: begin
        rd_value = IdValue;
        ro       = 1'b1;
      end
      RegVersion: begin
        rd_value[VersionMajorLsb+:VersionMajorW] = VersionMajor;
        rd_value[VersionMinorLsb+:VersionMinorW] = VersionMinor;
        ro                                       = 1'b1;
      end
      RegConfig0: begin
        rd_value = Config0Value;
        ro       = 1'b1;
      end
      RegConfig1: begin
        rd_value = Config1Value;
        ro       = 1'b1;
      end
      RegCtrl: begin
        rd_value[CtrlPfEnableLsb]    = pf_enable_q;
        rd_value[CtrlScrubEnableLsb] = scrub_enable_q;
      end
      RegScrubInterval:
      rd_value[ScrubIntervalIntervalLsb+:ScrubIntervalIntervalW] = scrub_interval_q;
      RegHashMask0: rd_value = hash_mask_q[0];
      RegHashMask1: rd_value = hash_mask_q[1];
      RegPortWeight: begin
        for (int unsigned p = 0; p < MaxPorts; p++) begin
          rd_value[p*PortWeightW+:PortWeightW] = port_weight_q[p];
        end
      end
      RegSpmBaseLo: rd_value = spm_base_q[31:0];
      RegSpmBaseHi: rd_value[AddrHiW-1:0] = spm_base_q[AddrW-1:32];
      RegPfCtrl: begin
        rd_value[PfCtrlPartEnableLsb+:PfCtrlPartEnableW]   = pf_part_enable_q;
        rd_value[PfCtrlStreamsLsb+:PfCtrlStreamsW]         = pf_streams_q;
        rd_value[PfCtrlMshrReserveLsb+:PfCtrlMshrReserveW] = pf_reserve_q;
      end
      RegPfDepth: begin
        rd_value[PfDepthMaxDepthLsb+:PfDepthMaxDepthW] = pf_depth_q;
        rd_value[PfDepthBudgetLsb+:PfDepthBudgetW]     = pf_budget_q;
      end
      RegWbAttr: begin
        rd_value[WbAttrQosLsb+:WbAttrQosW]   = wb_qos_q;
        rd_value[WbAttrProtLsb+:WbAttrProtW] = wb_prot_q;
      end
      default: begin
        if (part_sel) begin
          rd_value[MaxWays-1:0] = part_ways_q[part_idx];
        end else if (user_sel) begin
          rd_value[PortUserPartLsb+:PortUserPartW] = port_user_q[user_idx].part;
          rd_value[PortUserHintLsb+:PortUserHintW] = port_user_q[user_idx].hint;
          rd_value[PortUserEnLsb]                  = port_user_q[user_idx].en;
        end else begin
          sel = 1'b0;
        end
      end
    endcase
  end

  assign wr_value = merge(rd_value, acc_i.wdata, acc_i.bmask);
  assign wr_ways = wr_value[MaxWays-1:0] & WayMask;
  assign wr_streams = wr_value[PfCtrlStreamsLsb+:PfCtrlStreamsW];
  assign wr_reserve = wr_value[PfCtrlMshrReserveLsb+:PfCtrlMshrReserveW];
  assign wr_depth = wr_value[PfDepthMaxDepthLsb+:PfDepthMaxDepthW];
  assign wr_budget = wr_value[PfDepthBudgetLsb+:PfDepthBudgetW];
  assign wr_user = '{
          en: wr_value[PortUserEnLsb],
          hint: axl_pkg::axl_pf_hint_e'(wr_value[PortUserHintLsb+:PortUserHintW]),
          part: wr_value[PortUserPartLsb+:PortUserPartW]
      };

  // Reserved values and state checks (doc/registers.rst, "Access rules and errors").
  always_comb begin : p_reserved
    err = 1'b0;
    case (acc_i.word)
      RegScrubInterval: err = (wr_value[ScrubIntervalIntervalLsb+:ScrubIntervalIntervalW] == '0);
      RegSpmBaseLo, RegSpmBaseHi: err = (spm_ways_i != '0) || spm_drain_i;
      RegPfCtrl: begin
        err = (wr_streams == '0) || (32'(wr_streams) > Cfg.NumStreams) ||
              (32'(wr_reserve) >= Cfg.NumMshr);
      end
      RegPfDepth: begin
        err = (wr_depth == '0) || (32'(wr_depth) > Cfg.PfBudget) || (wr_budget == '0) ||
              (32'(wr_budget) > Cfg.PfBudget);
      end
      default: begin
        if (part_sel && (32'(part_idx) < NumParts)) begin
          err = (wr_ways == '0) || ((wr_ways & spm_ways_i) != '0);
        end
      end
    endcase
  end

  assign ans_o.sel   = sel;
  assign ans_o.ro    = sel && ro;
  assign ans_o.err   = sel && err;
  assign ans_o.rdata = rd_value;

  always_comb begin : p_write_enable
    we_ctrl     = wr_ok_i && (acc_i.word == RegCtrl);
    we_scrub    = wr_ok_i && (acc_i.word == RegScrubInterval);
    we_hash[0]  = wr_ok_i && (acc_i.word == RegHashMask0);
    we_hash[1]  = wr_ok_i && (acc_i.word == RegHashMask1);
    we_weight   = wr_ok_i && (acc_i.word == RegPortWeight);
    we_spm_lo   = wr_ok_i && (acc_i.word == RegSpmBaseLo);
    we_spm_hi   = wr_ok_i && (acc_i.word == RegSpmBaseHi);
    we_pf_ctrl  = wr_ok_i && (acc_i.word == RegPfCtrl);
    we_pf_depth = wr_ok_i && (acc_i.word == RegPfDepth);
    we_wb_attr  = wr_ok_i && (acc_i.word == RegWbAttr);
    for (int unsigned p = 0; p < MaxParts; p++) begin
      we_part[p] = wr_ok_i && part_sel && (32'(part_idx) == p) && (p < NumParts);
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      we_user[p] = wr_ok_i && user_sel && (32'(user_idx) == p);
    end
  end

  assign part_wr_o = (we_part != '0);

  // ---------------------------------------------------------------------------------------------
  // Registers. Fields the configuration does not have stay zero.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_ff
    if (!rst_ni) begin
      pf_enable_q      <= 1'b1;
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= ScrubIntervalReset;
    end else begin
      if (we_ctrl) begin
        pf_enable_q    <= wr_value[CtrlPfEnableLsb];
        scrub_enable_q <= wr_value[CtrlScrubEnableLsb];
      end
      if (we_scrub) begin
        scrub_interval_q <= wr_value[ScrubIntervalIntervalLsb+:ScrubIntervalIntervalW];
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : gen_hash
    localparam logic [31:0] HashReset = (h == 0) ? HashMask0Reset : HashMask1Reset;
    always_ff @(posedge clk_i or negedge rst_ni) begin : p_hash_ff
      if (!rst_ni) begin
        hash_mask_q[h] <= HashUsed[h] ? HashReset : '0;
      end else if (we_hash[h] && HashUsed[h]) begin
        hash_mask_q[h] <= wr_value;
      end
    end
  end

  for (genvar p = 0; p < MaxPorts; p++) begin : gen_weight
    if (p < NumPorts) begin : gen_used
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_weight_ff
        if (!rst_ni) begin
          port_weight_q[p] <= PortWeightReset;
        end else if (we_weight) begin
          port_weight_q[p] <= wr_value[p*PortWeightW+:PortWeightW];
        end
      end
    end else begin : gen_unused
      assign port_weight_q[p] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_spm_base_ff
    if (!rst_ni) begin
      spm_base_q <= SpmBaseReset;
    end else begin
      if (we_spm_lo) begin
        spm_base_q[31:0] <= wr_value & SpmBaseMask[31:0];
      end
      if (we_spm_hi) begin
        spm_base_q[AddrW-1:32] <= wr_value[AddrHiW-1:0] & SpmBaseMask[AddrW-1:32];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pf_ff
    if (!rst_ni) begin
      pf_part_enable_q <= PartMask;
      pf_streams_q     <= StreamsReset;
      pf_reserve_q     <= ReserveReset;
      pf_depth_q       <= BudgetReset;
      pf_budget_q      <= BudgetReset;
      wb_qos_q         <= '0;
      wb_prot_q        <= '0;
    end else begin
      if (we_pf_ctrl) begin
        pf_part_enable_q <= wr_value[PfCtrlPartEnableLsb+:PfCtrlPartEnableW] & PartMask;
        pf_streams_q     <= wr_streams;
        pf_reserve_q     <= wr_reserve;
      end
      if (we_pf_depth) begin
        pf_depth_q  <= wr_depth;
        pf_budget_q <= wr_budget;
      end
      if (we_wb_attr) begin
        wb_qos_q  <= wr_value[WbAttrQosLsb+:WbAttrQosW];
        wb_prot_q <= wr_value[WbAttrProtLsb+:WbAttrProtW];
      end
    end
  end

  for (genvar p = 0; p < MaxParts; p++) begin : gen_part
    if (p < NumParts) begin : gen_used
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_part_ff
        if (!rst_ni) begin
          part_ways_q[p] <= WayMask;
        end else if (we_part[p]) begin
          part_ways_q[p] <= wr_ways;
        end
      end
    end else begin : gen_unused
      assign part_ways_q[p] = '0;
    end
  end

  for (genvar p = 0; p < MaxPorts; p++) begin : gen_user
    if (p < NumPorts) begin : gen_used
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_user_ff
        if (!rst_ni) begin
          port_user_q[p] <= '0;
        end else if (we_user[p]) begin
          port_user_q[p] <= wr_user;
        end
      end
    end else begin : gen_unused
      assign port_user_q[p] = '0;
    end
  end

  always_comb begin : p_part_union
    part_union_o = '0;
    for (int unsigned p = 0; p < MaxParts; p++) begin
      part_union_o = part_union_o | part_ways_q[p];
    end
  end

  always_comb begin : p_csr
    csr_o                 = '0;
    csr_o.hash_mask       = hash_mask_q;
    csr_o.part_ways       = part_ways_q;
    csr_o.spm_base        = spm_base_q;
    csr_o.pf_enable       = pf_enable_q;
    csr_o.scrub_enable    = scrub_enable_q;
    csr_o.scrub_interval  = scrub_interval_q;
    csr_o.port_weight     = port_weight_q;
    csr_o.pf_part_enable  = pf_part_enable_q;
    csr_o.pf_max_depth    = pf_depth_q;
    csr_o.pf_budget       = pf_budget_q;
    csr_o.pf_streams      = pf_streams_q;
    csr_o.pf_mshr_reserve = pf_reserve_q;
    csr_o.wb_qos          = wb_qos_q;
    csr_o.wb_prot         = wb_prot_q;
    csr_o.port_user       = port_user_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "Cfg is not a legal configuration")
  `AXL_ELAB_CHECK(gen_chk_spm_align, SpmAlignW >= 14 && SpmAlignW <= 20,
                  "scratchpad window alignment outside 16 KiB to 1 MiB")
  `AXL_ELAB_CHECK(gen_chk_part_num, RegPartWaysNum == MaxParts && RegPartWaysStride == 1,
                  "PART_WAYS array of the map does not match MaxParts")
  `AXL_ELAB_CHECK(gen_chk_part_align, RegPartWays[PartIdxW-1:0] == '0,
                  "PART_WAYS0 not aligned to the array size")
  `AXL_ELAB_CHECK(gen_chk_pf_w, PfFieldsMatch, "prefetch fields of the map do not match axl_csr_t")
  `AXL_ELAB_CHECK(gen_chk_user_map, UserFieldsMatch,
                  "PORT_USER array of the map does not match MaxPorts and axl_port_user_t")
  `AXL_ELAB_CHECK(gen_chk_user_align, RegPortUser[PortIdxW-1:0] == '0,
                  "PORT_USER0 not aligned to the array size")

  // Way-mask invariants: every partition keeps a cache way, none allocates a scratchpad way.
  for (genvar p = 0; p < NumParts; p++) begin : gen_part_chk
    `AXL_ASSERT(a_part_nonzero, part_ways_q[p] != '0)
    `AXL_ASSERT(a_part_spm_disjoint, (part_ways_q[p] & spm_ways_i) == '0)
  end
  `AXL_ASSERT(a_spm_base_align, (spm_base_q & ~SpmBaseMask) == '0)
`ifndef AXL_ASSERT_OFF
  logic pf_legal;  // the prefetch registers hold legal values
  assign pf_legal = (pf_streams_q != '0) && (32'(pf_streams_q) <= Cfg.NumStreams) &&
      (pf_budget_q != '0) && (32'(pf_budget_q) <= Cfg.PfBudget) && (pf_depth_q != '0) &&
      (32'(pf_depth_q) <= Cfg.PfBudget);
`endif
  `AXL_ASSERT(a_pf_legal, pf_legal)
  `AXL_ASSERT_KNOWN(a_out_known, {ans_o, part_wr_o, csr_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
