// Depth and budget rules of the training unit's update stage (U), for its destination entry and
// the donor chosen in M.
//
// A new stream takes one line (the largest depth with the aggressive hint), a confirmed one its
// start depth, 1 + floor(PfLat / gap) from the gap between its first two events: from the free
// budget, to which the entry's own depth has returned, or what is there; when that falls short
// of the target it also takes one line from the donor. The target is kept as the entry's need.
// An existing stream gains one line on an in-flight hit (or when it holds less than its need):
// from the free budget, else from the donor. A donor gives only a line above its own need, or
// above MinDepth once it has no line in flight. The outputs are the entry's new depth and need,
// the new free budget and the donor's new depth, which U writes at its edge.
// Latency: combinational, from U's registers and the table. No handshake; clk_i and rst_ni
// clock the assertions only.
`include "axl_assert.svh"

module axl_pf_depth (
    input logic clk_i,  // clock of the assertions
    input logic rst_ni,  // asynchronous reset of the assertions
    input logic valid_i,  // U writes its destination this cycle
    input logic [axl_pf_pkg::DepthW-1:0] max_depth_i,  // largest depth in use
    input logic [axl_pf_pkg::DepthW-1:0] free_i,  // free budget
    // Event and action of U
    input logic alloc_i,  // new stream
    input logic confirm_i,  // the stream is confirmed: start depth from the gap
    input logic raise_i,  // first demand hit on a line still in flight
    input logic aggr_i,  // aggressive hint
    // Destination and donor as they are now
    input logic dest_valid_i,  // the destination holds a stream (its depth returns on ALLOC)
    input logic [axl_pf_pkg::DepthW-1:0] dest_depth_i,  // its depth
    input logic [axl_pf_pkg::DepthW-1:0] dest_need_i,  // its need
    input logic [axl_pf_pkg::AgeW-1:0] dest_age_i,  // cycles since its first event
    input logic donor_any_i,  // M chose a donor
    input logic [axl_pf_pkg::DepthW-1:0] donor_depth_i,  // its depth (zero without one)
    input logic [axl_pf_pkg::DepthW-1:0] donor_need_i,  // its need
    input logic donor_idle_i,  // it has no line in flight
    // New values
    output logic [axl_pf_pkg::DepthW-1:0] depth_o,  // destination's depth
    output logic [axl_pf_pkg::DepthW-1:0] need_o,  // destination's need
    output logic [axl_pf_pkg::DepthW-1:0] free_o,  // free budget
    output logic [axl_pf_pkg::DepthW-1:0] donor_depth_o,  // donor's depth
    output logic steal_o,  // one line moves from the donor
    output logic short_o  // depth wanted that neither budget nor donor had (observation)
);

  import axl_pf_pkg::*;

  localparam logic [DepthW-1:0] MinDepthV = DepthW'(MinDepth);
  localparam logic [DepthW-1:0] DepthOne = 1;

  // Start depth of a stream whose first two events came `gap` cycles apart: one plus the number
  // of constants floor(PfLat / j), j = 1 .. MaxDepthCap - 1, at or above the gap, which is
  // 1 + floor(PfLat / gap) without a divider (a thermometer of AgeW-bit compares).
  function automatic logic [DepthW-1:0] gap_depth(logic [AgeW-1:0] gap);
    logic [DepthW-1:0] n;
    n = DepthOne;
    for (int unsigned j = 1; j < MaxDepthCap; j++) begin
      if (32'(gap) <= (PfLat / j)) n = n + DepthOne;
    end
    return n;
  endfunction

  logic              set;  // the depth is set to a target (new, confirmed)
  logic [DepthW-1:0] set_need;  // that target
  logic [DepthW-1:0] gap_need;  // 1 + floor(PfLat / gap) for the destination's age
  logic [DepthW-1:0] start_depth;  // start depth from the observed gap
  logic [DepthW-1:0] avail;  // free budget plus the entry's own depth
  logic              set_fits;  // avail covers set_need
  logic              donor_ok;  // the donor has a line above its floor
  logic [DepthW-1:0] donor_floor;  // its need, or MinDepth once it has no line in flight
  logic              want_one;  // an existing stream asks for one more line
  logic              take_free;  // that line comes from the free budget

  assign gap_need = gap_depth(dest_age_i);
  assign start_depth = (gap_need < max_depth_i) ? gap_need : max_depth_i;

  always_comb begin : p_budget
    set         = alloc_i || confirm_i;
    set_need    = alloc_i ? (aggr_i ? max_depth_i : DepthOne) : start_depth;
    avail       = free_i + (dest_valid_i ? dest_depth_i : '0);
    set_fits    = (avail >= set_need);
    donor_floor = donor_idle_i ? MinDepthV : donor_need_i;
    donor_ok    = donor_any_i && (donor_depth_i > donor_floor);
    want_one    = (raise_i && (dest_depth_i < max_depth_i)) || (dest_depth_i < dest_need_i);
    take_free   = !set && want_one && (free_i != '0);
    // A set that the free budget cannot cover takes all of it and one line from the donor: the
    // same rule as an existing stream that asks for a line with nothing free.
    steal_o     = donor_ok && (set ? !set_fits : (want_one && (free_i == '0)));
    need_o      = set ? set_need : dest_need_i;
    if (set) begin
      // Without the fit, avail < set_need <= max_depth_i: the donor's line cannot overshoot.
      depth_o = set_fits ? set_need : (avail + DepthW'(steal_o));
      free_o  = set_fits ? (avail - set_need) : '0;
    end else begin
      depth_o = dest_depth_i + DepthW'(take_free || steal_o);
      free_o  = free_i - DepthW'(take_free);
    end
    donor_depth_o = donor_depth_i - DepthW'(steal_o);
    short_o = set ? (depth_o < set_need) : (want_one && !take_free && !steal_o);
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef AXL_ASSERT_OFF
  logic [31:0] lines_before;  // free budget, destination and donor depth before the update
  logic [31:0] lines_after;  // the same after it

  assign lines_before = 32'(free_i) + (dest_valid_i ? 32'(dest_depth_i) : '0) + 32'(donor_depth_i);
  assign lines_after  = 32'(free_o) + 32'(depth_o) + 32'(donor_depth_o);
`endif

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_NEVER(a_steal_no_donor, valid_i && steal_o && !donor_ok)
  `AXL_ASSERT_NEVER(a_steal_floor, valid_i && steal_o && (donor_depth_o < donor_floor))
  `AXL_ASSERT(a_need_range, valid_i && set |-> (need_o >= MinDepthV) && (need_o <= max_depth_i))
  `AXL_ASSERT(a_lines_kept, valid_i |-> (lines_after == lines_before))
  `AXL_ASSERT(a_depth_max,
              valid_i && (set || (dest_depth_i <= max_depth_i)) |-> (depth_o <= max_depth_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
