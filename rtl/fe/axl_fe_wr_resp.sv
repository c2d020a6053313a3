// Write response tracking of the port front end: 16 write entries, one per write burst, with
// acknowledgement counting and B ordering per ID.
//
// An entry is allocated when the assembler loads a burst. Each line request pushed for it
// raises its pending count and each acknowledgement from a bank (or, for an atomic returning
// data, from the reorder buffer) lowers it. The entry is complete once its last W beat has
// been consumed (done) and nothing is pending: every line of the burst is then ordered at its
// bank. Complete entries that have no older entry of the same ID left compete in a round-robin
// arbiter for the B register, so B responses of one ID keep AW order while IDs may overtake.
// Latency: the last acknowledgement -> complete (registered) -> B register, two cycles.
// Handshakes: allocation fires with alloc_i while alloc_avail_o; B valid/ready from a register.
`include "axl_assert.svh"

module axl_fe_wr_resp #(
    localparam int unsigned EntW = axl_fe_pkg::WrEntryW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Allocation
    output logic alloc_avail_o,  // alloc_idx_o is free
    output logic [EntW-1:0] alloc_idx_o,  // entry of the next allocation
    input logic alloc_i,  // allocate alloc_idx_o
    input logic [axl_pkg::IdW-1:0] alloc_id_i,  // AWID of the burst
    input axl_pkg::axl_resp_e alloc_resp_i,  // response decided at the AW
    // Assembler events
    input logic issue_i,  // a line request of the entry was pushed
    input logic [EntW-1:0] issue_idx_i,  // its entry
    input logic done_i,  // the entry's last W beat was consumed
    input logic [EntW-1:0] done_idx_i,  // its entry
    input logic err_i,  // the burst got an error in the assembler
    input logic [EntW-1:0] err_idx_i,  // its entry
    input axl_pkg::axl_resp_e err_resp_i,  // the error (DECERR line, SLVERR WLAST)
    // Acknowledgements
    input logic ack_valid_i,  // bank acknowledgement of a line request
    input logic [EntW-1:0] ack_idx_i,  // its entry (request tag)
    input axl_pkg::axl_resp_e ack_resp_i,  // bank response
    input logic ack_exokay_i,  // exclusive write passed and was performed
    input logic amo_ack_valid_i,  // atomic response via the reorder buffer
    input logic [EntW-1:0] amo_ack_idx_i,  // its entry
    input axl_pkg::axl_resp_e amo_ack_resp_i,  // bank response
    // B channel
    output logic b_valid_o,  // B valid
    input logic b_ready_i,  // B taken
    output axl_pkg::axl_b_t b_o  // BID, BRESP
);

  localparam int unsigned N = axl_fe_pkg::WrEntries;
  localparam int unsigned PendW = axl_fe_pkg::LineCntW;

  logic [N-1:0] valid_d, valid_q;
  logic [N-1:0] done_d, done_q;
  logic [N-1:0][PendW-1:0] pend_d, pend_q;
  logic [N-1:0][N-1:0] dep_d, dep_q;  // dep[e][j]: j is an older entry of e's ID
  logic [axl_pkg::IdW-1:0] id_q[N];
  axl_pkg::axl_resp_e resp_q[N];
  logic [N-1:0] alloc_oh;
  logic [N-1:0] issue_oh;
  logic [N-1:0] done_oh;
  logic [N-1:0] ack_oh;
  logic [N-1:0] amo_ack_oh;
  logic [N-1:0] err_oh;
  axl_pkg::axl_resp_e resp_d[N];
  logic [N-1:0] rel_oh;
  logic [N-1:0] same_id;
  logic [N-1:0] idle;  // nothing pending
  logic [N-1:0] eligible;

  logic free_valid_d, free_valid_q;
  logic [EntW-1:0] free_idx_d, free_idx_q;
  logic [EntW-1:0] free_enc_idx;
  logic free_enc_valid;
  logic [N-1:0] free_oh;  // free_idx_q while free_valid_q
  logic [N-1:0] free_cand;  // free entries other than free_idx_q, from registers and releases

  logic [N-1:0] gnt_oh;
  logic [EntW-1:0] gnt_idx;
  logic gnt_valid;
  logic b_load;
  logic b_valid_d, b_valid_q;
  axl_pkg::axl_b_t b_d, b_q;

  // A bank error in any acknowledgement of the burst is the burst's response; an exclusive
  // write (one line, one acknowledgement) that its bank performed turns OKAY into EXOKAY.
  function automatic axl_pkg::axl_resp_e merge_resp(axl_pkg::axl_resp_e old_resp,
                                                    axl_pkg::axl_resp_e bank, logic exokay);
    if ((bank == axl_pkg::AXL_RESP_SLVERR) || (bank == axl_pkg::AXL_RESP_DECERR)) return bank;
    if (exokay && (old_resp == axl_pkg::AXL_RESP_OKAY)) return axl_pkg::AXL_RESP_EXOKAY;
    return old_resp;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_events
    alloc_oh   = '0;
    issue_oh   = '0;
    done_oh    = '0;
    ack_oh     = '0;
    amo_ack_oh = '0;
    err_oh     = '0;
    if (err_i) err_oh[err_idx_i] = 1'b1;
    if (alloc_i) alloc_oh[free_idx_q] = 1'b1;
    if (issue_i) issue_oh[issue_idx_i] = 1'b1;
    if (done_i) done_oh[done_idx_i] = 1'b1;
    if (ack_valid_i) ack_oh[ack_idx_i] = 1'b1;
    if (amo_ack_valid_i) amo_ack_oh[amo_ack_idx_i] = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation: free_idx_q changes only when it is allocated
  // ---------------------------------------------------------------------------------------------
  // The successor is encoded from registered state and this cycle's releases, free_idx_q
  // excluded, so the allocation (the assembler's burst load) only selects between holding
  // free_idx_q and taking the successor; the candidates are those of ~valid_d.
  assign alloc_avail_o = free_valid_q;
  assign alloc_idx_o   = free_idx_q;

  axl_prio_enc #(
      .N(N)
  ) u_free_enc (
      .in_i   (free_cand),
      .idx_o  (free_enc_idx),
      .valid_o(free_enc_valid)
  );

  always_comb begin : p_free_cand
    free_oh = '0;
    if (free_valid_q) free_oh[free_idx_q] = 1'b1;
    free_cand = (~valid_q | rel_oh) & ~free_oh;
  end

  always_comb begin : p_free
    free_valid_d = free_valid_q;
    free_idx_d   = free_idx_q;
    if (alloc_i || !free_valid_q) begin
      free_valid_d = free_enc_valid;
      free_idx_d   = free_enc_idx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  assign valid_d = (valid_q | alloc_oh) & ~rel_oh;
  assign done_d  = (done_q | done_oh) & ~rel_oh;

  always_comb begin : p_pending
    for (int unsigned e = 0; e < N; e++) begin
      pend_d[e] = pend_q[e];
      if (alloc_oh[e]) begin
        pend_d[e] = '0;
      end else begin
        pend_d[e] = pend_q[e] + PendW'(issue_oh[e]) - PendW'(ack_oh[e]) - PendW'(amo_ack_oh[e]);
      end
      idle[e] = (pend_q[e] == '0);
    end
  end

  always_comb begin : p_same_id
    for (int unsigned j = 0; j < N; j++) begin
      same_id[j] = valid_q[j] && !rel_oh[j] && (id_q[j] == alloc_id_i);
    end
  end

  always_comb begin : p_dep
    for (int unsigned e = 0; e < N; e++) begin
      dep_d[e] = alloc_oh[e] ? same_id : (dep_q[e] & ~rel_oh);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // B selection
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_eligible
    for (int unsigned e = 0; e < N; e++) begin
      eligible[e] = valid_q[e] && done_q[e] && idle[e] && (dep_q[e] == '0);
    end
  end

  axl_rr_arb #(
      .N(N)
  ) u_b_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (b_load),
      .gnt_o      (gnt_oh),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // The entry is released when its B enters the B register.
  assign b_load = gnt_valid && (!b_valid_q || b_ready_i);
  assign rel_oh = b_load ? gnt_oh : '0;

  always_comb begin : p_b
    b_valid_d = b_valid_q;
    b_d = b_q;
    if (b_load) begin
      b_valid_d = 1'b1;
      b_d = '{id: id_q[gnt_idx], resp: resp_q[gnt_idx]};
    end else if (b_ready_i) begin
      b_valid_d = 1'b0;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o = b_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q      <= '0;
      done_q       <= '0;
      pend_q       <= '0;
      dep_q        <= '0;
      free_valid_q <= 1'b0;
      free_idx_q   <= '0;
      b_valid_q    <= 1'b0;
    end else begin
      valid_q      <= valid_d;
      done_q       <= done_d;
      pend_q       <= pend_d;
      dep_q        <= dep_d;
      free_valid_q <= free_valid_d;
      free_idx_q   <= free_idx_d;
      b_valid_q    <= b_valid_d;
    end
  end

  // The response starts as decided at the AW and collects bank and assembler errors.
  always_comb begin : p_resp
    for (int unsigned e = 0; e < N; e++) begin
      resp_d[e] = resp_q[e];
      if (ack_oh[e]) resp_d[e] = merge_resp(resp_d[e], ack_resp_i, ack_exokay_i);
      if (amo_ack_oh[e]) resp_d[e] = merge_resp(resp_d[e], amo_ack_resp_i, 1'b0);
      if (err_oh[e]) resp_d[e] = merge_resp(resp_d[e], err_resp_i, 1'b0);
    end
  end

  always_ff @(posedge clk_i) begin : p_entry_data
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_oh[e]) begin
        id_q[e]   <= alloc_id_i;
        resp_q[e] <= alloc_resp_i;
      end else if (ack_oh[e] || amo_ack_oh[e] || err_oh[e]) begin
        resp_q[e] <= resp_d[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_b_data
    if (b_load) begin
      b_q <= b_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_tag, EntW < axl_pkg::ReqTagW, "write entry does not fit the tag")
  `AXL_ASSERT(a_alloc_free, alloc_i |-> free_valid_q && !valid_q[free_idx_q])
  `AXL_ASSERT(a_issue_valid, issue_i |-> valid_q[issue_idx_i] && !done_q[issue_idx_i])
  `AXL_ASSERT(a_done_valid, done_i |-> valid_q[done_idx_i] && !done_q[done_idx_i])
  `AXL_ASSERT(a_err_valid, err_i |-> valid_q[err_idx_i] && !done_q[err_idx_i])
  // Acknowledgements only for entries with requests pending: no counter underflow.
  `AXL_ASSERT(a_ack_pending, ack_valid_i |-> valid_q[ack_idx_i] && (pend_q[ack_idx_i] != '0))
  `AXL_ASSERT(a_amo_ack_pending,
              amo_ack_valid_i |-> valid_q[amo_ack_idx_i] && (pend_q[amo_ack_idx_i] != '0))
  `AXL_ASSERT_NEVER(a_ack_same, ack_valid_i && amo_ack_valid_i && (ack_idx_i == amo_ack_idx_i))
  `AXL_ASSERT_NEVER(a_pend_overflow, issue_i && (pend_q[issue_idx_i] == '1))
  `AXL_ASSERT_ONEHOT0(a_rel_onehot, rel_oh)
  `AXL_ASSERT_NEVER(a_rel_dep, (rel_oh & ~eligible) != '0)
  `AXL_ASSERT_HANDSHAKE(a_b_hs, b_valid_o, b_ready_i, b_o)
  `AXL_ASSERT_KNOWN(a_b_known, {b_valid_o, alloc_avail_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
