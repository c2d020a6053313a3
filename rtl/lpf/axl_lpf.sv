// List prefetcher (doc/lpf.rst): NumEngines list engines that record the demand misses of a
// bound port, partition and page window into lists in memory and replay them as prefetches.
//
// Each engine (axl_lpf_engine) offers one request at a time; a round-robin arbiter over the
// engines loads the output register, the unit's one crossbar requester (AXL_SRC_LPF). A
// prefetch goes to bank k only under the credit rule of the stream prefetcher: the unit's
// prefetches outstanding at k below NumMshr - pf_mshr_reserve, and the bank's free MSHR count
// (registered) above the reserve. Answers are routed to the engine named by tag bits 5:4 and
// always taken. Latency: a request is on req_valid_o the cycle after the engine offers it (the
// output register). Handshakes: req valid/ready (req_valid_o from a flop, payload stable until
// taken); rsp valid/ready with rsp_ready_o high; bank events and commands are strobes.
`include "axl_assert.svh"

module axl_lpf #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned NumEngines = Cfg.NumPorts,  // list engines, 1 to 4
    localparam int unsigned NumBanks = Cfg.NumBanks,  // banks
    localparam int unsigned NumWays = Cfg.NumWays,  // ways
    localparam int unsigned WayCntW = $clog2(NumWays + 1)  // width of a way count
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Registers, per engine
    input axl_lpf_pkg::axl_lpf_cfg_t [NumEngines-1:0] cfg_i,  // configuration
    input logic [NumEngines-1:0] cmd_valid_i,  // command strobe
    input axl_lpf_pkg::axl_lpf_cmd_t [NumEngines-1:0] cmd_i,  // command
    output axl_lpf_pkg::axl_lpf_status_t [NumEngines-1:0] status_o,  // status, from flops
    output axl_lpf_pkg::axl_lpf_pmu_t [NumEngines-1:0] pmu_o,  // PMU strobes
    // Shared register values and the scratchpad slot table
    input axl_pkg::axl_csr_t csr_i,  // hash_mask, spm_base, pf_mshr_reserve are read
    input logic [NumWays-1:0][axl_pkg::WayW-1:0] spm_way_i,  // way of scratchpad slot k
    input logic [WayCntW-1:0] spm_num_ways_i,  // number of scratchpad ways
    // Banks
    input logic [NumBanks-1:0] evt_valid_i,  // event strobe per bank, no backpressure
    input axl_lpf_pkg::axl_lpf_event_t [NumBanks-1:0] evt_i,  // event per bank
    input logic [NumBanks-1:0][axl_pkg::MshrIdxW:0] mshr_free_i,  // free MSHRs per bank
    // Crossbar requester
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // the crossbar takes it
    output axl_pkg::axl_req_t req_o,  // request
    input logic rsp_valid_i,  // answer valid
    output logic rsp_ready_o,  // always high
    input axl_pkg::axl_rsp_t rsp_i  // answer
);

  import axl_pkg::*;
  import axl_lpf_pkg::*;

  localparam int unsigned EngIdxW = idx_w(NumEngines);
  localparam int unsigned BankIdxW = idx_w(NumBanks);
  localparam int unsigned CredW = MshrIdxW + 2;  // credit arithmetic, one bit of headroom
  localparam int unsigned SlotIdxW = $clog2(PfSlots);

  // ---------------------------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0][MshrIdxW:0] mshr_free_q;
  logic [NumBanks-1:0][MshrIdxW:0] out_q;  // the unit's prefetches outstanding per bank
  logic [NumBanks-1:0] credit_ok;
  logic [CredW-1:0] credit_lim;  // NumMshr - reserve, at least 0
  logic [CredW-1:0] reserve;

  assign reserve = (32'(csr_i.pf_mshr_reserve) >= Cfg.NumMshr) ? CredW'(Cfg.NumMshr) :
      CredW'(csr_i.pf_mshr_reserve);
  assign credit_lim = CredW'(Cfg.NumMshr) - reserve;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_credit
    assign credit_ok[b] = (CredW'(out_q[b]) < credit_lim) && (CredW'(mshr_free_q[b]) > reserve);
  end

  // ---------------------------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------------------------
  logic [NumEngines-1:0] eng_req_valid;
  axl_lpf_req_t [NumEngines-1:0] eng_req;
  logic [NumEngines-1:0] eng_gnt;
  logic [NumEngines-1:0][LineBits-1:0] eng_wr_data;
  logic [NumEngines-1:0] eng_rsp_valid;
  logic [NumEngines-1:0][PfSlots-1:0][BankW-1:0] eng_slot_bank;
  axl_lpf_pmu_t [NumEngines-1:0] eng_pmu;
  logic rsp_mine;  // the answer is the unit's
  logic [EngIdxW-1:0] rsp_eng;

  assign rsp_mine = rsp_valid_i && (rsp_i.src == AXL_SRC_LPF);
  assign rsp_eng  = EngIdxW'(rsp_i.tag[TagIdxW+:EngW]);

  for (genvar e = 0; e < NumEngines; e++) begin : gen_eng
    assign eng_rsp_valid[e] = rsp_mine && (rsp_eng == EngIdxW'(unsigned'(e)));

    axl_lpf_engine #(
        .Cfg(Cfg)
    ) u_engine (
        .clk_i         (clk_i),
        .test_mode_i   (test_mode_i),
        .rst_ni        (rst_ni),
        .cfg_i         (cfg_i[e]),
        .cmd_valid_i   (cmd_valid_i[e]),
        .cmd_i         (cmd_i[e]),
        .status_o      (status_o[e]),
        .pmu_o         (eng_pmu[e]),
        .csr_i         (csr_i),
        .spm_way_i     (spm_way_i),
        .spm_num_ways_i(spm_num_ways_i),
        .evt_valid_i   (evt_valid_i),
        .evt_i         (evt_i),
        .credit_ok_i   (credit_ok),
        .req_valid_o   (eng_req_valid[e]),
        .req_o         (eng_req[e]),
        .gnt_i         (eng_gnt[e]),
        .wr_data_o     (eng_wr_data[e]),
        .rsp_valid_i   (eng_rsp_valid[e]),
        .rsp_i         (rsp_i),
        .slot_bank_o   (eng_slot_bank[e])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Arbiter and output register
  // ---------------------------------------------------------------------------------------------
  logic [NumEngines-1:0] arb_gnt;
  logic [EngIdxW-1:0] arb_idx;
  logic arb_valid;
  logic load;  // the output register takes the granted engine's request
  logic oq_valid_q;
  logic [EngIdxW-1:0] oq_eng_q;
  axl_lpf_req_t oq_q;
  logic handshake;

  axl_rr_arb #(
      .N(NumEngines)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eng_req_valid),
      .advance_i  (load),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_idx),
      .gnt_valid_o(arb_valid)
  );

  assign handshake = oq_valid_q && req_ready_i;
  assign load = arb_valid && (!oq_valid_q || req_ready_i);
  assign eng_gnt = load ? arb_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      oq_valid_q  <= 1'b0;
      mshr_free_q <= '0;
    end else begin
      if (load) begin
        oq_valid_q <= 1'b1;
      end else if (req_ready_i) begin
        oq_valid_q <= 1'b0;
      end
      mshr_free_q <= mshr_free_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_oq
    if (load) begin
      oq_q <= eng_req[arb_idx];
      oq_eng_q <= arb_idx;
    end
  end

  // Outstanding prefetches per bank: up at the load of a prefetch, down at its answer (the bank
  // of the answer's slot, kept by its engine).
  logic pf_load;
  logic [BankW-1:0] pf_load_bank;
  logic pf_done;
  logic [BankW-1:0] pf_done_bank;

  assign pf_load = load && (eng_req[arb_idx].kind == LPF_REQ_PF);
  assign pf_load_bank = eng_req[arb_idx].bank;
  assign pf_done = rsp_mine && (rsp_i.op == AXL_OP_PREFETCH);
  assign pf_done_bank = eng_slot_bank[rsp_eng][rsp_i.tag[SlotIdxW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_out
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        out_q[b] <= out_q[b] + (MshrIdxW + 1)'(pf_load && (32'(pf_load_bank) == b)) -
            (MshrIdxW + 1)'(pf_done && (32'(pf_done_bank) == b));
      end
    end
  end

  // The crossbar request: the register's fields and the granted engine's write data.
  logic [EngW-1:0] oq_eng_tag;  // engine index in the tag's width

  always_comb begin : p_eng_tag
    oq_eng_tag = '0;
    oq_eng_tag[EngIdxW-1:0] = oq_eng_q;
  end

  always_comb begin : p_req
    req_o            = '0;
    req_o.op         = oq_q.op;
    req_o.addr       = {oq_q.line, OffW'(0)};
    req_o.src        = AXL_SRC_LPF;
    req_o.tag        = {oq_eng_tag, oq_q.idx};
    req_o.part       = oq_q.part;
    req_o.pf_hint    = AXL_PF_NONE;
    req_o.alloc      = oq_q.alloc;
    req_o.prot       = oq_q.prot;
    req_o.bank_valid = oq_q.bank_valid;
    req_o.bank       = oq_q.bank_valid ? oq_q.bank : '0;
    req_o.way        = oq_q.way;
    if (oq_q.kind == LPF_REQ_WR) begin
      req_o.wdata = eng_wr_data[oq_eng_q];
      req_o.wstrb = '1;
    end
  end

  assign req_valid_o = oq_valid_q;

  // The operations the unit sends, for the assertion below.
  logic req_op_ok;
  assign req_op_ok = (oq_q.op == AXL_OP_PREFETCH) || (oq_q.op == AXL_OP_READ) ||
      (oq_q.op == AXL_OP_WRITE) || (oq_q.op == AXL_OP_SPM_READ) || (oq_q.op == AXL_OP_SPM_WRITE);
  assign rsp_ready_o = 1'b1;

  // PMU: the engines' strobes with the handshakes of their requests.
  for (genvar e = 0; e < NumEngines; e++) begin : gen_pmu
    logic mine;
    assign mine = handshake && (oq_eng_q == EngIdxW'(unsigned'(e)));
    always_comb begin : p_pmu
      pmu_o[e] = eng_pmu[e];
      pmu_o[e].pf_issued = mine && (oq_q.kind == LPF_REQ_PF);
      pmu_o[e].list_rd = mine && (oq_q.kind == LPF_REQ_RD);
      pmu_o[e].list_wr = mine && (oq_q.kind == LPF_REQ_WR);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_engines, (NumEngines >= 1) && (NumEngines <= MaxEngines),
                  "NumEngines must be 1 to 4")
  `AXL_ELAB_CHECK(gen_chk_tag, EngW + TagIdxW == ReqTagW, "engine and slot must fill the tag")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_HANDSHAKE(a_req_stable, req_valid_o, req_ready_i, req_o)
  `AXL_ASSERT_ONEHOT0(a_arb_onehot, arb_gnt)
  `AXL_ASSERT(a_rsp_ready, rsp_ready_o)
  `AXL_ASSERT(a_rsp_engine, rsp_mine |-> (32'(rsp_eng) < NumEngines))
  `AXL_ASSERT(a_rsp_src, rsp_valid_i |-> (rsp_i.src == AXL_SRC_LPF))
  `AXL_ASSERT(a_req_op, req_valid_o |-> req_op_ok)
  `AXL_ASSERT(a_pf_credit, pf_load |-> credit_ok[pf_load_bank[BankIdxW-1:0]])
  `AXL_ASSERT(a_pf_done_out, pf_done |-> (out_q[pf_done_bank[BankIdxW-1:0]] != '0))
  for (genvar b = 0; b < NumBanks; b++) begin : gen_chk_out
    `AXL_ASSERT(a_out_bound, 32'(out_q[b]) <= Cfg.NumMshr)
  end
  `AXL_ASSERT_KNOWN(a_known_valid, req_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
