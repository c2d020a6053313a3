// Stream prefetcher: detects ascending, descending and constant-stride line streams in the
// demand events of every bank and issues AXL_OP_PREFETCH line requests ahead of each stream
// inside its 4 KiB page (a confirmed ascending stream also in the page after it), at a depth
// that starts from the observed gap between the stream's first events and adapts per stream
// under the global line budget.
//
// Pipeline: event intake (axl_pf_evt: per-bank FIFOs, round-robin, register), match (M) and
// update (U) of the stream table (axl_pf_train), then eligibility (I1), line and budget-slot
// choice under per-bank credits (I2) and the request spill register (axl_pf_issue). Latency: a
// bank event reaches U two cycles after pf_evt_valid_o, the table is written at the end of U,
// and a line it makes eligible is on req_valid_o three cycles later. Every register field read
// (the pf_* fields, spm_base, hash_mask) is registered here before any logic uses it; a change of
// spm_base, hash_mask or pf_part_enable blocks issue for one cycle.
// Handshakes: evt_valid_i are strobes without backpressure (an event that finds its bank's FIFO
// full is dropped); req valid/ready (req_valid_o from a flop); rsp valid/ready with rsp_ready_o
// always high: every prefetch request holds a budget slot, the request tag, until the bank
// answers it; an answer with pf_drop keeps the slot and the line is issued again. pf_enable low,
// or a change of pf_budget, pf_max_depth or pf_streams, clears the stream table and stops issue;
// requests already issued are still answered and free their slots. pmu_pf_issued_o strobes once
// per request handshake, from a flop, in the cycle after it.
`include "axl_assert.svh"

module axl_pf #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumBanks = Cfg.NumBanks  // banks
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, low
    input logic test_mode_i,  // scan test mode
    // Configuration: the pf_* fields, hash_mask and spm_base are used; the other fields are not
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_csr_t csr_i,  // register values
    /* verilator lint_on UNUSEDSIGNAL */
    // Training events and MSHR state from the banks
    input logic [NumBanks-1:0] evt_valid_i,  // event strobe
    input axl_pkg::axl_pf_event_t [NumBanks-1:0] evt_i,  // event per bank
    input logic [NumBanks-1:0][axl_pkg::MshrIdxW:0] mshr_free_i,  // free
    // Prefetch requests to the crossbar (requester NumPorts)
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // request taken
    output axl_pkg::axl_req_t req_o,  // prefetch request
    // Responses from the crossbar: one per request, src AXL_SRC_PF, tag = budget slot
    input logic rsp_valid_i,  // response valid
    output logic rsp_ready_o,  // always high
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_rsp_t rsp_i,  // response, no data
    /* verilator lint_on UNUSEDSIGNAL */
    // Performance monitor
    output logic pmu_pf_issued_o  // strobe, the cycle after each prefetch handed to the crossbar
);

  import axl_pkg::*;
  import axl_pf_pkg::*;

  localparam int unsigned NumStreams = Cfg.NumStreams;

  localparam int unsigned MaxDepth = (Cfg.PfBudget < MaxDepthCap) ? Cfg.PfBudget : MaxDepthCap;
  localparam int unsigned StreamCntW = CsrStreamsW;
  localparam int unsigned WinLog = $clog2(Cfg.CacheBytes);  // scratchpad window size, log2
  localparam int unsigned WinW = AddrW - WinLog;  // window base bits compared

  // ---------------------------------------------------------------------------------------------
  // Register fields in use, registered once: no path runs from csr_i past these flops (the
  // port's input delay leaves no room for logic behind it). A change of the budget, the largest
  // depth or the streams in use clears the table for one cycle, so that the budget invariant
  // holds for the new values. A change of the bank hash or the partition enables is flagged
  // (cfg_new_q) so that the issue unit issues nothing in the cycle whose I1 registers were
  // computed from the old value; the issue unit does the same for the scratchpad window, which
  // it takes from spm_in_q once its request register is empty.
  // ---------------------------------------------------------------------------------------------
  logic [     DepthW-1:0] max_depth_d;  // min(pf_max_depth, MaxDepth), at least 1
  logic [     DepthW-1:0] max_depth_q;
  logic [     DepthW-1:0] budget_d;  // min(pf_budget, PfBudget), at least 1
  logic [     DepthW-1:0] budget_q;
  logic [ StreamCntW-1:0] streams_d;  // min(pf_streams, NumStreams), at least 1
  logic [ StreamCntW-1:0] streams_q;
  logic [ NumStreams-1:0] use_q;  // entries below streams_q
  logic                   enable_q;  // pf_enable registered
  logic                   change_q;  // a value changed at the last edge
  logic [   MaxParts-1:0] part_en_q;
  logic [CsrReserveW-1:0] reserve_q;
  logic [       WinW-1:0] spm_in_q;  // scratchpad window base, registered
  logic                   cfg_new_q;  // hash_q or part_en_q changed at the last edge
  logic                   en;  // prefetcher enabled

  always_comb begin : p_csr_limits
    max_depth_d = (32'(csr_i.pf_max_depth) > MaxDepth) ? DepthW'(MaxDepth) :
        ((csr_i.pf_max_depth == '0) ? DepthW'(1) : csr_i.pf_max_depth);
    budget_d = (32'(csr_i.pf_budget) > Cfg.PfBudget) ? DepthW'(Cfg.PfBudget) :
        ((csr_i.pf_budget == '0) ? DepthW'(1) : csr_i.pf_budget);
    streams_d = (32'(csr_i.pf_streams) > NumStreams) ? StreamCntW'(NumStreams) :
        ((csr_i.pf_streams == '0) ? StreamCntW'(1) : csr_i.pf_streams);
  end

  // The bank hash, registered; a change of it or of the partition enables sets cfg_new_q.
  logic [1:0][HashMaskW-1:0] hash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_csr
    if (!rst_ni) begin
      max_depth_q <= DepthW'(MaxDepth);
      budget_q    <= DepthW'(Cfg.PfBudget);
      streams_q   <= StreamCntW'(NumStreams);
      enable_q    <= 1'b0;
      change_q    <= 1'b0;
      part_en_q   <= '0;
      reserve_q   <= '0;
      spm_in_q    <= '0;
      hash_q      <= '0;
      cfg_new_q   <= 1'b0;
    end else begin
      max_depth_q <= max_depth_d;
      budget_q <= budget_d;
      streams_q <= streams_d;
      enable_q <= csr_i.pf_enable;
      change_q    <= (max_depth_d != max_depth_q) || (budget_d != budget_q) ||
          (streams_d != streams_q);
      part_en_q <= csr_i.pf_part_enable;
      reserve_q <= csr_i.pf_mshr_reserve;
      spm_in_q <= csr_i.spm_base[AddrW-1:WinLog];
      hash_q <= csr_i.hash_mask;
      cfg_new_q <= (csr_i.hash_mask != hash_q) || (csr_i.pf_part_enable != part_en_q);
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : gen_use
    assign use_q[s] = (unsigned'(s) < 32'(streams_q));
  end

  assign en = enable_q && !change_q;

  // ---------------------------------------------------------------------------------------------
  // Event intake
  // ---------------------------------------------------------------------------------------------
  logic        [NumBanks-1:0] evt_drop;  // event lost to a full FIFO (observation only)
  logic                       tevt_valid;
  logic                       tevt_ready;
  axl_pf_evt_t                tevt;

  axl_pf_evt #(
      .Cfg(Cfg)
  ) u_evt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .en_i       (en),
      .part_en_i  (part_en_q),
      .evt_valid_i(evt_valid_i),
      .evt_i      (evt_i),
      .drop_o     (evt_drop),
      .out_valid_o(tevt_valid),
      .out_ready_i(tevt_ready),
      .out_o      (tevt)
  );

  // ---------------------------------------------------------------------------------------------
  // Stream table
  // ---------------------------------------------------------------------------------------------
  axl_pf_stream_t [NumStreams-1:0] stream_tab;
  logic           [NumStreams-1:0] stream_busy;  // entries the update stage writes now
  logic           [NumStreams-1:0] stream_alloc;  // entries receiving a new stream now
  logic           [NumStreams-1:0] stream_issue;  // entry that issued a line
  logic           [NumStreams-1:0] stream_idle;  // entries without lines in flight
  logic           [NumStreams-1:0] stream_hold;  // entries that issue nothing for now

  axl_pf_train #(
      .Cfg(Cfg)
  ) u_train (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en),
      .max_depth_i(max_depth_q),
      .budget_i   (budget_q),
      .use_i      (use_q),
      .evt_valid_i(tevt_valid),
      .evt_ready_o(tevt_ready),
      .evt_i      (tevt),
      .issue_i    (stream_issue),
      .idle_i     (stream_idle),
      .table_o    (stream_tab),
      .busy_o     (stream_busy),
      .alloc_o    (stream_alloc),
      .hold_o     (stream_hold)
  );

  // ---------------------------------------------------------------------------------------------
  // Issue and budget slots
  // ---------------------------------------------------------------------------------------------
  axl_pf_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .en_i       (en),
      .hash_mask_i(hash_q),
      .spm_win_i  (spm_in_q),
      .cfg_new_i  (cfg_new_q),
      .part_en_i  (part_en_q),
      .reserve_i  (reserve_q),
      .budget_i   (budget_q),
      .mshr_free_i(mshr_free_i),
      .table_i    (stream_tab),
      .busy_i     (stream_busy),
      .alloc_i    (stream_alloc),
      .hold_i     (stream_hold),
      .issue_o    (stream_issue),
      .idle_o     (stream_idle),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_o      (req_o),
      .rsp_valid_i(rsp_valid_i),
      .rsp_ready_o(rsp_ready_o),
      .rsp_i      (rsp_i)
  );

  // The PMU strobe from a flop: req_ready_i ends the crossbar's ready path, and a path from it
  // to an output would cross two units' budgets in one cycle.
  logic pmu_issued_q;  // a request handshake in the cycle before

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pmu
    if (!rst_ni) begin
      pmu_issued_q <= 1'b0;
    end else begin
      pmu_issued_q <= req_valid_o && req_ready_i;
    end
  end

  assign pmu_pf_issued_o = pmu_issued_q;

  // ---------------------------------------------------------------------------------------------
  // Observation points for a passive coverage monitor
  // ---------------------------------------------------------------------------------------------
  logic obs_evt_drop;  // a bank event was dropped

  assign obs_evt_drop = |evt_drop;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_tag, Cfg.PfBudget <= (1 << ReqTagW), "PfBudget must fit the request tag")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  // Request handshake stability, for the port (the issue unit's spill register drives it).
  `AXL_ASSERT_HANDSHAKE(a_req_stable, req_valid_o, req_ready_i, req_o)
  `AXL_ASSERT(a_req_op, req_valid_o |-> (req_o.op == AXL_OP_PREFETCH) && req_o.alloc)
  `AXL_ASSERT(a_req_src, req_valid_o |-> (req_o.src == AXL_SRC_PF))
  `AXL_ASSERT(a_req_tag, req_valid_o |-> (32'(req_o.tag) < Cfg.PfBudget))
  `AXL_ASSERT(a_req_line, req_valid_o |-> (req_o.addr[OffW-1:0] == '0))
  `AXL_ASSERT(a_rsp_ready, rsp_ready_o)
  // One strobe per handshake, in the cycle after it, and none otherwise: the register block's
  // count equals the requests taken.
  `AXL_ASSERT(a_pmu_issued, 1'b1 |=> (pmu_pf_issued_o == $past(req_valid_o && req_ready_i)))
  `AXL_ASSERT_KNOWN(a_known_req_valid, req_valid_o)
  `AXL_ASSERT_KNOWN(a_known_req, req_valid_o ? req_o : '0)
  `AXL_ASSERT_KNOWN(a_known_rsp_ready, rsp_ready_o)
  `AXL_ASSERT_KNOWN(a_known_evt_valid, evt_valid_i)
  `AXL_ASSERT_KNOWN(a_known_rsp_valid, rsp_valid_i)
  for (genvar k = 0; k < NumBanks; k++) begin : gen_known_evt
    `AXL_ASSERT_KNOWN(a_known_evt, evt_valid_i[k] ? evt_i[k] : '0)
  end
  /* verilator lint_on SYNCASYNCNET */

`ifndef AXL_ASSERT_OFF
  c_evt_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_evt_drop);
`endif

endmodule
