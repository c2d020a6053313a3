// APB4 subordinate of the register block, in the APB clock domain.
//
// The access is offered to the request crossing from the setup phase on (PSEL high) with the
// APB signals as payload; APB holds them stable until the transfer completes. PREADY stays low
// until the response has come back through the response crossing, whose output register drives
// PRDATA and PSLVERR; PREADY is high for exactly the last cycle of the access phase, in which the
// response is taken. One access is in flight at a time. A response that arrives with no access
// in flight or with the tag of another access (possible only after a reset of one clock domain
// alone) is dropped. After a reset of this domain a read of ID is sent first and responses are
// dropped until its tag comes back, so an abandoned access never answers a later one.
// Latency: request offered in the setup phase; PREADY high in the cycle the response crossing
// delivers; doc/registers.rst gives the total per clock ratio.
`include "axl_assert.svh"

module axl_regs_apb (
    input logic clk_i,  // APB clock (pclk_i)
    input logic rst_ni,  // APB reset, active low, synchronized
    // APB4 subordinate
    input logic psel_i,  // PSEL
    input logic penable_i,  // PENABLE
    input logic pwrite_i,  // PWRITE
    input logic [axl_pkg::ApbAddrW-1:0] paddr_i,  // PADDR
    input logic [axl_regs_pkg::RegW-1:0] pwdata_i,  // PWDATA
    input logic [axl_regs_pkg::StrbW-1:0] pstrb_i,  // PSTRB
    input logic [2:0] pprot_i,  // PPROT (not checked)
    output logic [axl_regs_pkg::RegW-1:0] prdata_o,  // PRDATA
    output logic pready_o,  // PREADY
    output logic pslverr_o,  // PSLVERR
    // Access toward the core domain (request crossing)
    output logic req_valid_o,  // access offered
    input logic req_ready_i,  // access taken by the crossing
    output axl_regs_pkg::axl_regs_req_t req_o,  // access
    // Response from the core domain (response crossing)
    input logic rsp_valid_i,  // response delivered
    output logic rsp_ready_o,  // response taken
    input axl_regs_pkg::axl_regs_rsp_t rsp_i  // response
);

  localparam int unsigned GuardW = 2;  // guard counter width
  // pclk_i cycles after reset before the first request: the crossing's acknowledge synchronizer
  // (two stages, reset low) shows the core side's real level again.
  localparam logic [GuardW-1:0] GuardCycles = 2'd3;
  // Byte address of ID, read without side effects.
  localparam logic [axl_pkg::ApbAddrW-1:0] SyncAddr = {axl_regs_map_pkg::RegId, 2'b00};

  axl_regs_pkg::axl_regs_apb_state_e state_d;
  // Encoding as written: Yosys's FSM optimization did not finish on Gateway's whole top.
  (* fsm_encoding = "none" *)
  axl_regs_pkg::axl_regs_apb_state_e state_q;
  logic [GuardW-1:0] guard_d, guard_q;  // cycles waited in APB_GUARD
  logic busy_d, busy_q;  // access sent, not yet completed on APB
  logic tag_d, tag_q;  // tag of the last request sent
  logic req_fire;
  logic rsp_match;  // the response carries the tag of the last request sent
  logic complete;  // last cycle of the access phase

  assign req_valid_o = (state_q == axl_regs_pkg::APB_SYNC) ||
      ((state_q == axl_regs_pkg::APB_RUN) && psel_i && !busy_q);
  assign req_fire = req_valid_o && req_ready_i;
  assign rsp_match = rsp_valid_i && (rsp_i.tag == tag_q);
  // The response crossing's outputs are flops of this domain; PREADY is their AND with the
  // in-flight flag and the tag compare, so PREADY, PRDATA and PSLVERR are known and zero while
  // no response of the access is held.
  assign pready_o = busy_q && rsp_match;
  assign prdata_o = pready_o ? rsp_i.rdata : '0;
  assign pslverr_o = pready_o && rsp_i.slverr;
  assign complete = psel_i && penable_i && pready_o;
  // The response of the access is taken in the cycle the transfer completes; any other response
  // (of an access abandoned by a reset of presetn_i, or repeated by a reset of one side of a
  // crossing) is dropped at once.
  assign rsp_ready_o = complete || !busy_q || !rsp_match;

  // Every request carries the inverse of the last tag; the tag register resets to 0, so the
  // read of ID sent after reset carries tag 1. Responses come back in request order, and at
  // most one access (tag unknown) was abandoned by the reset: if it had tag 0 it is dropped in
  // APB_DRAIN; if it had tag 1 it ends APB_DRAIN and the read's own response (tag 1) is dropped
  // in APB_RUN, ahead of the response of the first APB access (tag 0).
  always_comb begin : p_req
    if (state_q == axl_regs_pkg::APB_SYNC) begin
      req_o.write = 1'b0;
      req_o.addr  = SyncAddr;
      req_o.wdata = '0;
      req_o.strb  = '0;
    end else begin
      req_o.write = pwrite_i;
      req_o.addr  = paddr_i;
      req_o.wdata = pwdata_i;
      req_o.strb  = pstrb_i;
    end
    req_o.tag = !tag_q;
  end

  always_comb begin : p_state
    state_d = state_q;
    guard_d = guard_q;
    unique case (state_q)
      axl_regs_pkg::APB_GUARD: begin
        guard_d = guard_q + 1'b1;
        if (guard_q == GuardCycles - 1'b1) begin
          state_d = axl_regs_pkg::APB_SYNC;
        end
      end
      axl_regs_pkg::APB_SYNC: begin
        if (req_fire) begin
          state_d = axl_regs_pkg::APB_DRAIN;
        end
      end
      axl_regs_pkg::APB_DRAIN: begin
        if (rsp_match) begin
          state_d = axl_regs_pkg::APB_RUN;
        end
      end
      axl_regs_pkg::APB_RUN: begin
        state_d = axl_regs_pkg::APB_RUN;
      end
    endcase
  end

  always_comb begin : p_busy
    busy_d = busy_q;
    if (req_fire && (state_q == axl_regs_pkg::APB_RUN)) begin
      busy_d = 1'b1;
    end else if (complete) begin
      busy_d = 1'b0;
    end
  end

  assign tag_d = req_fire ? !tag_q : tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_ff
    if (!rst_ni) begin
      state_q <= axl_regs_pkg::APB_GUARD;
      guard_q <= '0;
      busy_q  <= 1'b0;
      tag_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      guard_q <= guard_d;
      busy_q  <= busy_d;
      tag_q   <= tag_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  // APB4 protocol, as rules on the requester (AMBA APB Protocol Specification, "Operating
  // states"): PENABLE only with PSEL; a setup phase is followed by an access phase; PENABLE is
  // low after a completed transfer; the transfer's signals are stable from setup to completion;
  // PSTRB is low on reads.
  `AXL_ASSUME(a_apb_enable_sel, penable_i |-> psel_i)
  `AXL_ASSUME(a_apb_setup_access, psel_i && !penable_i |=> psel_i && penable_i)
  `AXL_ASSUME(a_apb_wait_access, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `AXL_ASSUME(a_apb_end_access, psel_i && penable_i && pready_o |=> !penable_i)
  `AXL_ASSUME(a_apb_stable, psel_i && !(penable_i && pready_o) |=> $stable
                            ({pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i}))
  `AXL_ASSUME(a_apb_read_strb, psel_i && !pwrite_i |-> pstrb_i == '0)
  `AXL_ASSUME(a_apb_sel_known, !$isunknown(psel_i))
  `AXL_ASSUME(a_apb_ctrl_known, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i, pstrb_i}))
  `AXL_ASSUME(a_apb_wdata_known, psel_i && pwrite_i |-> !$isunknown(pwdata_i))

  // Subordinate side: PREADY only in the access phase; one access in flight.
  `AXL_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i)
  `AXL_ASSERT_HANDSHAKE(a_req_stable, req_valid_o, req_ready_i, req_o)
  // No response is taken as the answer of another access: PREADY only with the tag of the access
  // in flight, and a response with that tag is never dropped. Responses come back in request
  // order, so in APB_RUN between accesses a response can only carry the tag of the last request
  // sent (a late or repeated answer of it, or of the read of ID); another tag would be an answer
  // that a later one overtook.
  `AXL_ASSERT(a_rsp_own, pready_o |-> rsp_i.tag == tag_q && busy_q)
  `AXL_ASSERT(a_rsp_kept, rsp_valid_i && busy_q && rsp_i.tag == tag_q && !complete |-> !rsp_ready_o)
  `AXL_ASSERT(a_busy_run, busy_q |-> state_q == axl_regs_pkg::APB_RUN)
  `AXL_ASSERT_NEVER(
      a_rsp_order, state_q == axl_regs_pkg::APB_RUN && !busy_q && rsp_valid_i && rsp_i.tag != tag_q)
  `AXL_ASSERT_KNOWN(a_out_known, {pready_o, pslverr_o, prdata_o, req_valid_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
