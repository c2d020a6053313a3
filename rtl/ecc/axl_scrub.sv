// Patrol scrubber of one bank: every `interval_i` cycles, while `enable_i`, it presents the next
// (set, way) of the bank as a scrub step; a new interval_i applies at once, also while enabled. The
// step enters the pipeline at S1 at the lowest priority (step_take_i); at S3 it either passes
// (step_done_i: the tags of the set are checked and corrected, and the line of the way is read at
// S4 and checked at S5 if it holds data) or is dropped by a set hazard (step_drop_i), in which case
// it is presented again at once. The walk goes through every way of a set, then the next set, and
// wraps around. A step that has waited the smaller of interval_i and UrgentWait cycles for S1 is
// flagged urgent (step_urgent_o) and then goes ahead of requests, so that request traffic cannot
// starve the scrubber. Latency: the interval counts from the cycle after a step passes S3.
// Handshakes: step_valid_o is held until step_take_i; at most one step is in the pipeline.
`include "axl_assert.svh"

module axl_scrub #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg),
    localparam int unsigned WayW = axl_pkg::cfg_way_w(Cfg)
) (
    input  logic            clk_i,          // clock
    input  logic            rst_ni,         // asynchronous reset, active low
    // Configuration
    input  logic            enable_i,       // scrubbing on
    input  logic [    15:0] interval_i,     // cycles between steps (0 is treated as 1)
    // Steps
    output logic            step_valid_o,   // a step waits for S1
    output logic [SetW-1:0] step_set_o,     // its set
    output logic [WayW-1:0] step_way_o,     // its way
    output logic            step_urgent_o,  // it has waited UrgentWait cycles
    input  logic            step_take_i,    // issued at S1
    input  logic            step_done_i,    // passed S3
    input  logic            step_drop_i     // dropped at S3, to be issued again
);

  import axl_pkg::*;

  localparam int unsigned Sets = cfg_sets(Cfg);
  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned PosW = SetW + WayW;
  localparam logic [PosW-1:0] PosLast = PosW'(Sets * Ways - 1);
  localparam logic [PosW-1:0] PosOne = 1;
  localparam logic [15:0] CntOne = 1;
  localparam logic [15:0] CntMax = '1;
  localparam int unsigned UrgentWait = 255;  // longest wait of a step behind requests
  localparam int unsigned AgeW = $clog2(UrgentWait + 1);
  localparam logic [AgeW-1:0] AgeMax = AgeW'(UrgentWait);
  localparam logic [AgeW-1:0] AgeOne = 1;

  logic [15:0] cnt_q, cnt_d;  // cycles since the last step passed S3 (saturating)
  logic            due;  // the interval has elapsed
  logic [AgeW-1:0] urgent_wait;  // wait after which a step goes ahead of requests

  // interval_i of 0 acts as 1; a changed interval_i is compared at once.
  assign due = (17'(cnt_q) + 17'd1) >= 17'(interval_i);
  assign urgent_wait = (32'(interval_i) >= UrgentWait) ? AgeMax :
                       (interval_i == '0) ? AgeOne : AgeW'(interval_i);
  logic pend_q, pend_d;  // a step waits for S1
  logic busy_q, busy_d;  // a step is between S1 and S3
  logic [PosW-1:0] pos_q, pos_d;  // {set, way} of the next step
  logic [AgeW-1:0] age_q, age_d;  // cycles the pending step has waited, saturating

  always_comb begin : p_next
    cnt_d  = cnt_q;
    pend_d = pend_q;
    busy_d = busy_q;
    pos_d  = pos_q;
    if (!pend_q && !busy_q) begin
      if (!enable_i) begin
        cnt_d = '0;
      end else if (due) begin
        pend_d = 1'b1;
      end else if (cnt_q != CntMax) begin
        cnt_d = cnt_q + CntOne;
      end
    end
    if (step_take_i) begin
      pend_d = 1'b0;
      busy_d = 1'b1;
    end
    if (step_drop_i) begin
      busy_d = 1'b0;
      pend_d = 1'b1;
    end
    if (step_done_i) begin
      busy_d = 1'b0;
      cnt_d  = '0;
      pos_d  = (pos_q == PosLast) ? '0 : pos_q + PosOne;
    end
  end

  always_comb begin : p_age
    age_d = age_q;
    if (!pend_q || step_take_i) begin
      age_d = '0;
    end else if (age_q != AgeMax) begin
      age_d = age_q + AgeOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      cnt_q  <= '0;
      pend_q <= 1'b0;
      busy_q <= 1'b0;
      pos_q  <= '0;
      age_q  <= '0;
    end else begin
      cnt_q  <= cnt_d;
      pend_q <= pend_d;
      busy_q <= busy_d;
      pos_q  <= pos_d;
      age_q  <= age_d;
    end
  end

  assign step_valid_o = pend_q;
  assign step_set_o = pos_q[PosW-1:WayW];
  assign step_way_o = pos_q[WayW-1:0];
  assign step_urgent_o = pend_q && (age_q >= urgent_wait);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ASSERT(a_take_pending, step_take_i |-> pend_q)
  `AXL_ASSERT(a_result_busy, (step_done_i || step_drop_i) |-> busy_q)
  `AXL_ASSERT_NEVER(a_done_and_drop, step_done_i && step_drop_i)
  `AXL_ASSERT_NEVER(a_pend_and_busy, pend_q && busy_q)
  `AXL_ASSERT_KNOWN(a_known, {step_valid_o, pos_q})
  `AXL_ASSERT(a_step_due, $rose(pend_q) && !$past(step_drop_i) |-> $past(enable_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
