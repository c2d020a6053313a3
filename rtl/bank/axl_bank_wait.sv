// Wait table of one bank: requests parked at S3 until the event they wait for has happened.
//
// A request that cannot complete at S3 for want of an event leaves the request window and is
// stored here (the bank's request record; its data stays in the write data store under the
// record's entry index) with its wake-up reason (axl_bk_wake_t): the install of its line or of a
// line of its set, any install, a freed write-back entry, a freed merge-buffer entry, the atomic
// unit free of its tracked miss, or none (it only waits for older parked requests of its line).
// Order per line: a request whose line (set, for set/way and scratchpad operations) matches a
// parked entry parks behind it; `dep` records, at the park, every valid entry it matches, and an
// entry is replayed only when its `dep` entries are gone, so parked requests of one line replay
// oldest first. An entry is eligible when its event has happened (an event in the cycle of the
// park counts), it has no dependency and it is not in the pipeline; the lowest eligible entry is
// offered to S1 (rp_*). An entry stays allocated until its replay commits at S3 (done_i); a
// replay that must wait again is parked again in place (park_again_i) and keeps its dependants;
// a replay squashed at S3 by a set hazard, or killed at S1 or S2 by an older squash, is offered
// again. A parked atomic that allocated its MSHR keeps the response of a failed refill of its
// line for its replay (rp_resp_o).
// Latency: behind_o and room_o are combinational (S3); a park is visible in the next cycle.
// Handshakes: park, done, retry, kill are strobes; rp_take_i takes the offered entry.
`include "axl_assert.svh"

module axl_bank_wait #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned Depth = axl_bank_pkg::wait_depth(Cfg),
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // S3: order check and park
    input logic [axl_pkg::LineAddrW-1:0] s3_line_i,  // line (set in place) of the op in S3
    input logic s3_setlike_i,  // the op in S3 is ordered by its set (set/way, scratchpad)
    output logic behind_o,  // a parked entry matches the op in S3
    output logic room_o,  // a free entry
    input logic park_i,  // park the request in S3 in a new entry
    input logic park_again_i,  // the replay in S3 waits again in its entry
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_bank_pkg::WaitIdxW-1:0] park_idx_i,  // that entry
    /* verilator lint_on UNUSEDSIGNAL */
    input axl_bank_pkg::axl_bk_req_t park_req_i,  // request record
    input axl_bank_pkg::axl_bk_wake_t park_wake_i,  // wake-up reason
    input logic park_amo_own_i,  // atomic that allocated its MSHR at this S3
    input logic done_i,  // the replay in S3 committed: free its entry
    input logic retry_i,  // the replay in S3 was squashed by a set hazard
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_bank_pkg::WaitIdxW-1:0] s3_idx_i,  // entry of the replay in S3
    /* verilator lint_on UNUSEDSIGNAL */
    input logic kill_s2_i,  // the replay in S2 was killed
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_bank_pkg::WaitIdxW-1:0] s2_idx_i,  // its entry
    /* verilator lint_on UNUSEDSIGNAL */
    input logic kill_s1_i,  // the replay issued at S1 in this cycle is killed
    // Replay at S1
    output logic rp_valid_o,  // an entry is eligible
    output logic [axl_bank_pkg::WaitIdxW-1:0] rp_idx_o,  // lowest eligible entry
    output axl_bank_pkg::axl_bk_req_t rp_req_o,  // its request
    output axl_pkg::axl_resp_e rp_resp_o,  // failed refill of a parked atomic, else OKAY
    input logic rp_take_i,  // issued at S1 this cycle
    // Events
    input logic fill_i,  // FILL at S4 (an MSHR is released)
    input logic [axl_pkg::LineAddrW-1:0] fill_line_i,  // its line
    input axl_pkg::axl_resp_e fill_resp_i,  // its refill response
    input logic wb_free_i,  // a write-back entry was freed
    input logic wmb_free_i,  // a merge-buffer entry was freed
    input logic amo_free_i,  // the atomic unit tracks no atomic miss (a level)
    // Status
    output logic empty_o,  // no entry valid
    output logic free_evt_o  // an entry was freed
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  localparam int unsigned SetLo = cfg_bank_sel_w(Cfg);
  localparam int unsigned IdxW = idx_w(Depth);

  // Entry index at record width.
  function automatic logic [WaitIdxW-1:0] rec_idx(logic [IdxW-1:0] i);
    logic [WaitIdxW-1:0] r;
    r = '0;
    r[IdxW-1:0] = i;
    return r;
  endfunction

  logic [Depth-1:0] valid_q, valid_d;
  logic [Depth-1:0] inflight_q, inflight_d;  // replay issued, not yet back at S3
  logic [Depth-1:0] ready_q, ready_d;  // its event has happened
  logic [Depth-1:0][Depth-1:0] dep_q, dep_d;  // dep_q[e][j]: e replays after j
  axl_bk_wake_t [Depth-1:0] wake_q, wake_d;
  logic [Depth-1:0] setlike_q;
  logic [Depth-1:0] amo_own_q;
  axl_resp_e [Depth-1:0] resp_q, resp_d;
  axl_bk_req_t [Depth-1:0] req_q;
  logic [Depth-1:0][LineAddrW-1:0] line_q;  // line of each entry's request (req_q addr)

  logic [Depth-1:0] match;  // entries the op in S3 must follow
  logic [Depth-1:0] ev;  // the event of the entry happens this cycle
  logic [Depth-1:0] new_oh;  // entry taken by a park
  logic [Depth-1:0] again_oh;
  logic [Depth-1:0] done_oh;
  logic [Depth-1:0] clr_oh;  // replay back to parked: retry at S3, kill at S2 or S1
  logic [Depth-1:0] take_oh;
  logic [Depth-1:0] elig;
  logic [IdxW-1:0] free_idx;
  logic free_any;
  logic [IdxW-1:0] elig_idx;
  logic [SetW-1:0] s3_set;
  logic [LineAddrW-1:0] park_line;
  logic park_fill_line;
  logic park_fill_set;

  assign s3_set = s3_line_i[SetLo+:SetW];
  assign park_line = park_req_i.addr[AddrW-1:OffW];

  // ---------------------------------------------------------------------------------------------
  // Order check at S3: same line, or same set when either side is ordered by its set
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_match
    for (int unsigned e = 0; e < Depth; e++) begin
      match[e] = valid_q[e] && (line_q[e][SetLo+:SetW] == s3_set) &&
                 ((line_q[e] == s3_line_i) || setlike_q[e] || s3_setlike_i);
    end
  end

  assign behind_o = |match;
  assign room_o   = free_any;

  axl_prio_enc #(
      .N(Depth)
  ) u_free_enc (
      .in_i   (~valid_q),
      .idx_o  (free_idx),
      .valid_o(free_any)
  );

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_events
    for (int unsigned e = 0; e < Depth; e++) begin
      ev[e] = (wake_q[e].line && fill_i && (fill_line_i == line_q[e])) ||
              (wake_q[e].set && fill_i && (fill_line_i[SetLo+:SetW] == line_q[e][SetLo+:SetW])) ||
              (wake_q[e].fill && fill_i) || (wake_q[e].wb && wb_free_i) ||
              (wake_q[e].wmb && wmb_free_i) || (wake_q[e].amo && amo_free_i);
    end
  end

  assign park_fill_line = fill_i && (fill_line_i == park_line);
  assign park_fill_set  = fill_i && (fill_line_i[SetLo+:SetW] == park_line[SetLo+:SetW]);

  // ---------------------------------------------------------------------------------------------
  // Replay choice: lowest eligible entry
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_elig
    for (int unsigned e = 0; e < Depth; e++) begin
      elig[e] = valid_q[e] && ready_q[e] && !inflight_q[e] && (dep_q[e] == '0);
    end
  end

  axl_prio_enc #(
      .N(Depth)
  ) u_elig_enc (
      .in_i   (elig),
      .idx_o  (elig_idx),
      .valid_o(rp_valid_o)
  );

  assign rp_idx_o  = rec_idx(elig_idx);
  assign rp_req_o  = req_q[elig_idx];
  assign rp_resp_o = resp_q[elig_idx];

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_onehot
    for (int unsigned e = 0; e < Depth; e++) begin
      new_oh[e] = park_i && (free_idx == IdxW'(e));
      again_oh[e] = park_again_i && (park_idx_i[IdxW-1:0] == IdxW'(e));
      done_oh[e] = done_i && (s3_idx_i[IdxW-1:0] == IdxW'(e));
      take_oh[e] = rp_take_i && (elig_idx == IdxW'(e));
      clr_oh[e]   = (retry_i && (s3_idx_i[IdxW-1:0] == IdxW'(e))) ||
                    (kill_s2_i && (s2_idx_i[IdxW-1:0] == IdxW'(e))) ||
                    (kill_s1_i && take_oh[e]);
    end
  end

  always_comb begin : p_next
    valid_d    = (valid_q & ~done_oh) | new_oh;
    inflight_d = (inflight_q | take_oh) & ~clr_oh & ~again_oh & ~done_oh;
    ready_d    = ready_q | ev;
    wake_d     = wake_q;
    resp_d     = resp_q;
    for (int unsigned e = 0; e < Depth; e++) begin
      dep_d[e] = dep_q[e] & ~done_oh;
      // A parked atomic that allocated its MSHR answers with the error of that refill.
      if (valid_q[e] && amo_own_q[e] && fill_i && (fill_line_i == line_q[e]) &&
          (fill_resp_i != AXL_RESP_OKAY)) begin
        resp_d[e] = fill_resp_i;
      end
      if (new_oh[e] || again_oh[e]) begin
        wake_d[e] = park_wake_i;
        ready_d[e] = (park_wake_i == '0) || (park_wake_i.line && park_fill_line) ||
                     (park_wake_i.set && park_fill_set) || (park_wake_i.fill && fill_i) ||
                     (park_wake_i.wb && wb_free_i) || (park_wake_i.wmb && wmb_free_i) ||
                     (park_wake_i.amo && amo_free_i);
      end
      if (new_oh[e]) begin
        dep_d[e]  = match;
        resp_d[e] = AXL_RESP_OKAY;
      end
      // A replay that waits again for its own refill keeps the recorded error.
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q    <= '0;
      inflight_q <= '0;
      ready_q    <= '0;
      dep_q      <= '0;
      wake_q     <= '0;
      for (int unsigned e = 0; e < Depth; e++) resp_q[e] <= AXL_RESP_OKAY;
      amo_own_q <= '0;
    end else begin
      valid_q    <= valid_d;
      inflight_q <= inflight_d;
      ready_q    <= ready_d;
      dep_q      <= dep_d;
      wake_q     <= wake_d;
      resp_q     <= resp_d;
      for (int unsigned e = 0; e < Depth; e++) begin
        if (new_oh[e]) amo_own_q[e] <= park_amo_own_i;
        else if (again_oh[e] && park_amo_own_i) amo_own_q[e] <= 1'b1;
      end
    end
  end

  // Payload: one clock-gated register group per entry, loaded by the park into it.
  for (genvar e = 0; e < Depth; e++) begin : gen_payload
    axl_cg_reg #(
        .Width($bits(axl_bk_req_t) + 1)
    ) u_entry (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (new_oh[e]),
        .d_i        ({park_req_i, s3_setlike_i}),
        .q_o        ({req_q[e], setlike_q[e]})
    );
    assign line_q[e] = req_q[e].addr[AddrW-1:OffW];
  end

  assign empty_o = (valid_q == '0);
  assign free_evt_o = done_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_depth, (Depth >= 2) && (Depth <= MaxWait) && (MaxWait <= (1 << WaitIdxW)),
                  "wait table depth")
  `AXL_ASSERT_NEVER(a_park_full, park_i && !free_any)
  `AXL_ASSERT_NEVER(a_park_two, park_i && park_again_i)
  `AXL_ASSERT(a_again_valid,
              park_again_i |-> valid_q[park_idx_i[IdxW-1:0]] && inflight_q[park_idx_i[IdxW-1:0]])
  `AXL_ASSERT(a_done_valid,
              done_i |-> valid_q[s3_idx_i[IdxW-1:0]] && inflight_q[s3_idx_i[IdxW-1:0]])
  `AXL_ASSERT(a_retry_valid, retry_i |-> inflight_q[s3_idx_i[IdxW-1:0]])
  `AXL_ASSERT(a_kill_valid, kill_s2_i |-> inflight_q[s2_idx_i[IdxW-1:0]])
  `AXL_ASSERT(a_take_elig, rp_take_i |-> rp_valid_o)
  `AXL_ASSERT_ONEHOT0(a_clr_onehot_s3, {retry_i, done_i, park_again_i})
  `AXL_ASSERT_KNOWN(a_known, {rp_valid_o, valid_q, behind_o, room_o})
`ifndef AXL_ASSERT_OFF
  // Bounded wait: a parked request is replayed and committed within WaitBound cycles. The bound
  // is generous (refill round trips of a busy memory behind every MSHR of the bank, with the
  // write-back buffer full), so that only a request that waits for an event that never comes
  // trips it.
  localparam int unsigned WaitBound = 200_000;
  int unsigned age_q[Depth];
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_age
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Depth; e++) age_q[e] <= 0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        age_q[e] <= valid_d[e] && !new_oh[e] ? age_q[e] + 1 : 0;
      end
    end
  end
  for (genvar e = 0; e < Depth; e++) begin : gen_age
    `AXL_ASSERT(a_wait_bounded, age_q[e] < WaitBound)
    // An entry replays only after every older parked request of its line.
    `AXL_ASSERT(a_dep_valid, (dep_q[e] & ~valid_q) == '0)
    `AXL_ASSERT(a_no_self_dep, !dep_q[e][e])
  end
`endif
  /* verilator lint_on SYNCASYNCNET */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Simulation only: occupancy statistics
  // ---------------------------------------------------------------------------------------------
  // With the plusarg +axl_wait_stats the table counts, per cycle after the reset, how many
  // entries are valid, and prints the histogram at the end of the run: the measurement from
  // which the table is sized (doc/bank.rst, "Wait table").
  bit stats_on;
  longint unsigned stats_cycles;
  longint unsigned stats_hist[Depth+1];
  initial stats_on = $test$plusargs("axl_wait_stats");
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stats
    if (!rst_ni) begin
      stats_cycles <= 0;
      for (int unsigned n = 0; n <= Depth; n++) stats_hist[n] <= 0;
    end else if (stats_on) begin
      stats_cycles <= stats_cycles + 1;
      stats_hist[$countones(valid_q)] <= stats_hist[$countones(valid_q)] + 1;
    end
  end
  final begin
    if (stats_on && (stats_cycles != 0)) begin
      $write("WAIT_STATS %m depth %0d cycles %0d used", Depth, stats_cycles);
      for (int unsigned n = 0; n <= Depth; n++) $write(" %0d:%0d", n, stats_hist[n]);
      $write("\n");
    end
  end
`endif

endmodule
