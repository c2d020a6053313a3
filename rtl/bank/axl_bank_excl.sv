// Exclusive reservation table of one bank, read and written at the S3 ordering point.
//
// One entry {valid, line} per (port, reservation slot): NumPorts * ExclReservations entries. The
// entry of the request in S3, (src, excl_slot), is compared with the request's line in S3, in
// parallel with the tag decode (pass_o, combinational). At the commit of the request in S3
// (commit_i): an exclusive READ, or SPM_READ of a scratchpad way, sets its entry to its line; a
// write that is performed (WRITE, SPM_WRITE, an exclusive one that passes, ATOMIC) clears every
// entry holding its line, from every port and slot; an exclusive write that fails changes
// nothing. One request commits per cycle, so every decision sees every earlier one
// (architecture, "Exclusive accesses").
// Timing: the commit, the last signal of S3, only loads the two flags of a pending-update
// register (with the line and entry, loaded every cycle); the table applies that update in the
// next cycle, and pass_o and the table's next state read the table with the pending update
// applied, so the order of updates and decisions is that of the commits.
// Latency: pass_o combinational; an update is seen by the decision of the next cycle. No
// handshake.
`include "axl_assert.svh"

module axl_bank_excl #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumEnt = Cfg.NumPorts * axl_pkg::ExclReservations
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Request in S3
    input logic s3_req_i,  // a request is in S3
    input axl_pkg::axl_op_e s3_op_i,  // its operation
    input axl_pkg::axl_src_e s3_src_i,  // its requester
    input logic s3_excl_i,  // exclusive access
    input logic [axl_pkg::ExclSlotW-1:0] s3_slot_i,  // its reservation slot
    input logic [axl_pkg::LineAddrW-1:0] s3_line_i,  // its line
    input logic s3_spm_ok_i,  // an SPM_READ or SPM_WRITE names a scratchpad way (no DECERR)
    output logic pass_o,  // the entry of (src, slot) is valid and holds the line
    // S3 decision
    input logic commit_i  // the request in S3 passed S3
);

  import axl_pkg::*;

  localparam int unsigned EntW = idx_w(NumEnt);

  logic [NumEnt-1:0] valid_q, valid_d;
  logic [         NumEnt-1:0][LineAddrW-1:0] line_q;
  logic                                      own_ok;  // (src, slot) names an entry of this table
  logic [           EntW-1:0]                own;  // entry of (src, slot)
  logic                                      set;  // the request in S3 may set its entry
  logic                                      clr;  // the request in S3 may clear its line
  logic                                      is_write;
  logic                                      is_excl_wr;  // exclusive WRITE or SPM_WRITE
  logic                                      is_excl_rd;  // exclusive READ or SPM_READ
  // Unused top bits when there are fewer than four ports.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PortW+ExclSlotW-1:0]                own_full;
  /* verilator lint_on UNUSEDSIGNAL */
  // Pending update: the commit of the previous cycle, applied to the table in this cycle.
  logic                                      pend_set_q;
  logic                                      pend_clr_q;
  logic [           EntW-1:0]                pend_own_q;
  logic [      LineAddrW-1:0]                pend_line_q;
  logic [         NumEnt-1:0]                pend_match;  // valid entries holding pend_line_q
  logic [         NumEnt-1:0]                cur_valid;  // the table after the pending update
  logic [      LineAddrW-1:0]                own_line;  // line of entry own, likewise

  assign own_ok = s3_excl_i && (32'(s3_src_i) < Cfg.NumPorts);
  assign own_full = {s3_src_i[PortW-1:0], s3_slot_i};
  assign own = own_full[EntW-1:0];

  // The pending update, applied to registered state only: a clear, then a set (one of the two).
  always_comb begin : p_match
    for (int unsigned e = 0; e < NumEnt; e++) begin
      pend_match[e] = valid_q[e] && (line_q[e] == pend_line_q);
    end
  end

  always_comb begin : p_next
    valid_d = valid_q;
    if (pend_clr_q) valid_d = valid_q & ~pend_match;
    if (pend_set_q) valid_d[pend_own_q] = 1'b1;
  end

  assign cur_valid = valid_d;
  assign own_line = (pend_set_q && (pend_own_q == own)) ? pend_line_q : line_q[own];
  assign pass_o = own_ok && cur_valid[own] && (own_line == s3_line_i);

  // A failed exclusive write is not performed and clears nothing. Scratchpad accesses follow the
  // rules of cacheable ones; one answered DECERR reserves nothing.
  assign is_write = (s3_op_i == AXL_OP_WRITE) || (s3_op_i == AXL_OP_ATOMIC) ||
                    (s3_op_i == AXL_OP_SPM_WRITE);
  assign is_excl_wr = s3_excl_i && ((s3_op_i == AXL_OP_WRITE) || (s3_op_i == AXL_OP_SPM_WRITE));
  assign is_excl_rd = (s3_op_i == AXL_OP_READ) || ((s3_op_i == AXL_OP_SPM_READ) && s3_spm_ok_i);
  assign set = s3_req_i && own_ok && is_excl_rd;
  assign clr = s3_req_i && is_write && !(is_excl_wr && !pass_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q    <= '0;
      pend_set_q <= 1'b0;
      pend_clr_q <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      pend_set_q <= set && commit_i;
      pend_clr_q <= clr && commit_i;
    end
  end

  // Datapath: loaded every cycle, used only with a pending flag.
  always_ff @(posedge clk_i) begin : p_pend
    pend_own_q  <= own;
    pend_line_q <= s3_line_i;
  end

  always_ff @(posedge clk_i) begin : p_line
    if (pend_set_q) line_q[pend_own_q] <= pend_line_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_slots, ExclReservations == (1 << ExclSlotW), "slot index width")
  `AXL_ASSERT_NEVER(a_set_and_clear, set && clr)
  // A failed exclusive write (cacheable or scratchpad) clears no reservation.
  `AXL_ASSERT_NEVER(a_fail_no_clear, is_excl_wr && !pass_o && clr)
  // A write that was performed leaves no reservation of its line, so of competing exclusive
  // writes to one line at most one passes: once its pending clear has been applied, no valid
  // entry holds the line.
`ifndef AXL_ASSERT_OFF
  logic                 chk_clr_q;
  logic [LineAddrW-1:0] chk_line_q;
  logic                 chk_left;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk
    if (!rst_ni) begin
      chk_clr_q <= 1'b0;
    end else begin
      chk_clr_q <= pend_clr_q;
    end
  end
  always_ff @(posedge clk_i) begin : p_chk_line
    chk_line_q <= pend_line_q;
  end
  always_comb begin : p_chk_left
    chk_left = 1'b0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      if (valid_q[e] && (line_q[e] == chk_line_q)) chk_left = 1'b1;
    end
  end
`endif
  `AXL_ASSERT_NEVER(a_no_resv_after_write, chk_clr_q && chk_left)
  // An exclusive write passes only on a valid reservation of its own (port, slot) and line.
  `AXL_ASSERT(a_pass_own, pass_o |-> own_ok && cur_valid[own])
  `AXL_ASSERT_KNOWN(a_known, {pass_o, valid_q})
  /* verilator lint_on SYNCASYNCNET */

endmodule
