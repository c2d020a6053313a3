// Port front end: one AXI4 subordinate port (with AMBA 5 atomics) to line requests toward the
// crossbar, with a 32-entry read reorder buffer, write data buffering with B ordering, an
// exclusive monitor and the scratchpad mapping.
//
// Read path: AR -> axl_fe_rd_split (checks, split into lines, slot reservation) -> request
// multiplexer; responses -> axl_fe_rob -> R. Write path: AW, W -> axl_fe_wr_asm (checks, line
// assembly, atomics) -> request multiplexer; acknowledgements -> axl_fe_wr_resp -> B. An atomic
// returning data also holds a reorder slot and answers on R with its AWID. Responses are
// routed by the kind bit of their tag; every response is accepted (rsp_ready_o is high), since
// a slot or entry is reserved before its request leaves.
// Latency: unloaded read hit, the request register loads at the AR handshake edge; a response
// is on R in the cycle it arrives (reorder buffer bypass, R FIFO fall-through). Writes: last W beat
// of a line -> request FIFO -> request register; last acknowledgement -> B valid after two cycles.
// Handshakes: AXI valid/ready on every channel; valid/ready toward the crossbar.
`include "axl_assert.svh"

module axl_port_fe #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned PortIdx = 0,  // index of this port: request src
    localparam int unsigned DataW = Cfg.PortDataW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, low
    input logic test_mode_i,  // scan test mode
    // AXI write address channel
    input logic aw_valid_i,  // AWVALID
    output logic aw_ready_o,  // AWREADY
    input axl_pkg::axl_ax_t aw_i,  // AW payload
    // AXI write data channel
    input logic w_valid_i,  // WVALID
    output logic w_ready_o,  // WREADY
    input logic [DataW-1:0] w_data_i,  // WDATA
    input logic [DataW/8-1:0] w_strb_i,  // WSTRB
    input logic w_last_i,  // WLAST
    // AXI write response channel
    output logic b_valid_o,  // BVALID
    input logic b_ready_i,  // BREADY
    output axl_pkg::axl_b_t b_o,  // BID, BRESP
    // AXI read address channel
    input logic ar_valid_i,  // ARVALID
    output logic ar_ready_o,  // ARREADY
    input axl_pkg::axl_ax_t ar_i,  // AR payload
    // AXI read data channel
    output logic r_valid_o,  // RVALID
    input logic r_ready_i,  // RREADY
    output logic [DataW-1:0] r_data_o,  // RDATA
    output axl_pkg::axl_r_meta_t r_o,  // RID, RRESP, RLAST
    // Line requests toward the crossbar
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // request taken
    output axl_pkg::axl_req_t req_o,  // request, src=PortIdx
    // Responses from the crossbar
    input logic rsp_valid_i,  // response valid
    output logic rsp_ready_o,  // always high
    // src and op are implied by the tag; they are only checked by assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_rsp_t rsp_i,  // response
    /* verilator lint_on UNUSEDSIGNAL */
    // Configuration (the scratchpad fields and this port's AxUSER default concern the front end)
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_csr_t csr_i  // scratchpad base/ways, PORT_USER of this port
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SlotW = axl_fe_pkg::RobSlotW;
  localparam int unsigned EntW = axl_fe_pkg::WrEntryW;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned WayCntW = $clog2(NumWays + 1);

  // Scratchpad table
  logic [NumWays-1:0][axl_pkg::WayW-1:0] spm_way;
  logic [WayCntW-1:0] spm_num_ways;

  // Read splitter <-> reorder buffer and multiplexer
  logic rd_alloc_avail;
  logic rd_alloc_present;
  logic rd_busy;
  logic rd_alloc_fire;
  axl_fe_pkg::rob_meta_t rd_alloc_meta;
  logic [SlotW-1:0] alloc_slot;
  logic rd_rel_valid;
  logic rd_rel_ctx;
  logic rd_rel_last;
  logic rd_req_valid;
  logic rd_req_ready;
  axl_pkg::axl_req_cmd_t rd_req;

  // Write assembler <-> entries, reorder buffer and multiplexer
  logic ent_avail;
  logic [EntW-1:0] ent_idx;
  logic ent_alloc;
  logic [axl_pkg::IdW-1:0] ent_alloc_id;
  axl_pkg::axl_resp_e ent_alloc_resp;
  logic ent_issue;
  logic [EntW-1:0] ent_issue_idx;
  logic ent_done;
  logic [EntW-1:0] ent_done_idx;
  logic ent_err;
  logic [EntW-1:0] ent_err_idx;
  axl_pkg::axl_resp_e ent_err_resp;
  logic amo_alloc_req;
  logic amo_alloc_gnt;
  axl_fe_pkg::rob_meta_t amo_alloc_meta;
  logic nd_arrive_valid;
  logic [SlotW-1:0] nd_arrive_slot;
  logic wr_req_valid;
  logic wr_req_ready;
  axl_pkg::axl_req_cmd_t wr_req;
  axl_pkg::axl_req_data_t wr_pay;
  logic wr_pay_pop;

  // Exclusive monitor
  logic excl_set_valid;
  axl_fe_pkg::excl_rec_t excl_set;
  logic [axl_pkg::ExclSlotW-1:0] excl_set_slot;
  logic excl_chk_try;
  logic excl_chk_valid;
  axl_fe_pkg::excl_rec_t excl_chk;
  logic excl_chk_pass;
  logic excl_chk_room;
  logic [axl_pkg::ExclSlotW-1:0] excl_chk_slot;
  logic excl_drop;
  logic [axl_pkg::ExclSlotW-1:0] excl_drop_slot;
  logic [1:0] excl_unpin;
  logic [1:0][axl_pkg::ExclSlotW-1:0] excl_unpin_slot;

  // Responses
  logic rsp_is_wr;
  logic rob_rsp_valid;
  logic wr_ack_valid;
  logic amo_ack_valid;
  logic [EntW-1:0] amo_ack_entry;
  axl_pkg::axl_resp_e amo_ack_resp;

  // ---------------------------------------------------------------------------------------------
  // AxUSER default of this port
  // ---------------------------------------------------------------------------------------------
  // A requester that cannot drive AxUSER takes its partition and prefetch hint from PORT_USERn
  // (registers document, "Per-port default partition and prefetch hint"). The select is here,
  // inside the unit, so that the AW and AR input paths through it are timed with the unit; the
  // register value is a flop of the register block, quasi-static.
  axl_pkg::axl_ax_t aw_in;  // AW payload with the AxUSER default applied
  axl_pkg::axl_ax_t ar_in;  // AR payload with the AxUSER default applied

  always_comb begin : p_user_default
    aw_in = aw_i;
    ar_in = ar_i;
    if (csr_i.port_user[PortIdx].en) begin
      aw_in.user = {csr_i.port_user[PortIdx].hint, csr_i.port_user[PortIdx].part};
      ar_in.user = {csr_i.port_user[PortIdx].hint, csr_i.port_user[PortIdx].part};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scratchpad table
  // ---------------------------------------------------------------------------------------------
  axl_fe_spm_map #(
      .Cfg(Cfg)
  ) u_spm_map (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .spm_ways_i(csr_i.spm_ways),
      .way_o     (spm_way),
      .num_ways_o(spm_num_ways)
  );

  // ---------------------------------------------------------------------------------------------
  // Read path
  // ---------------------------------------------------------------------------------------------
  axl_fe_rd_split #(
      .Cfg    (Cfg),
      .PortIdx(PortIdx)
  ) u_rd_split (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (test_mode_i),
      .ar_valid_i      (ar_valid_i),
      .ar_ready_o      (ar_ready_o),
      .ar_i            (ar_in),
      .spm_base_i      (csr_i.spm_base),
      .spm_way_i       (spm_way),
      .spm_num_ways_i  (spm_num_ways),
      .alloc_avail_i   (rd_alloc_avail),
      .alloc_slot_i    (alloc_slot),
      .alloc_present_o (rd_alloc_present),
      .busy_o          (rd_busy),
      .alloc_fire_o    (rd_alloc_fire),
      .alloc_meta_o    (rd_alloc_meta),
      .rel_valid_i     (rd_rel_valid),
      .rel_ctx_i       (rd_rel_ctx),
      .rel_last_i      (rd_rel_last),
      .req_valid_o     (rd_req_valid),
      .req_ready_i     (rd_req_ready),
      .req_o           (rd_req),
      .excl_set_valid_o(excl_set_valid),
      .excl_set_o      (excl_set),
      .excl_slot_i     (excl_set_slot)
  );

  axl_fe_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_mode_i       (test_mode_i),
      .rd_alloc_avail_o  (rd_alloc_avail),
      .rd_alloc_present_i(rd_alloc_present),
      .rd_busy_i         (rd_busy),
      .rd_alloc_fire_i   (rd_alloc_fire),
      .rd_alloc_meta_i   (rd_alloc_meta),
      .amo_alloc_req_i   (amo_alloc_req),
      .amo_alloc_gnt_o   (amo_alloc_gnt),
      .amo_alloc_meta_i  (amo_alloc_meta),
      .alloc_slot_o      (alloc_slot),
      .nd_arrive_valid_i (nd_arrive_valid),
      .nd_arrive_slot_i  (nd_arrive_slot),
      .rsp_valid_i       (rob_rsp_valid),
      .rsp_slot_i        (rsp_i.tag[SlotW-1:0]),
      .rsp_resp_i        (rsp_i.resp),
      .rsp_exokay_i      (rsp_i.exokay),
      .rsp_poison_i      (rsp_i.poison),
      .rsp_rdata_i       (rsp_i.rdata),
      .rel_valid_o       (rd_rel_valid),
      .rel_ctx_o         (rd_rel_ctx),
      .rel_last_o        (rd_rel_last),
      .amo_ack_valid_o   (amo_ack_valid),
      .amo_ack_entry_o   (amo_ack_entry),
      .amo_ack_resp_o    (amo_ack_resp),
      .r_valid_o         (r_valid_o),
      .r_ready_i         (r_ready_i),
      .r_data_o          (r_data_o),
      .r_o               (r_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Write path
  // ---------------------------------------------------------------------------------------------
  axl_fe_wr_asm #(
      .Cfg    (Cfg),
      .PortIdx(PortIdx)
  ) u_wr_asm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .aw_valid_i       (aw_valid_i),
      .aw_ready_o       (aw_ready_o),
      .aw_i             (aw_in),
      .w_valid_i        (w_valid_i),
      .w_ready_o        (w_ready_o),
      .w_data_i         (w_data_i),
      .w_strb_i         (w_strb_i),
      .w_last_i         (w_last_i),
      .spm_base_i       (csr_i.spm_base),
      .spm_way_i        (spm_way),
      .spm_num_ways_i   (spm_num_ways),
      .ent_avail_i      (ent_avail),
      .ent_idx_i        (ent_idx),
      .ent_alloc_o      (ent_alloc),
      .ent_alloc_id_o   (ent_alloc_id),
      .ent_alloc_resp_o (ent_alloc_resp),
      .ent_issue_o      (ent_issue),
      .ent_issue_idx_o  (ent_issue_idx),
      .ent_done_o       (ent_done),
      .ent_done_idx_o   (ent_done_idx),
      .ent_err_o        (ent_err),
      .ent_err_idx_o    (ent_err_idx),
      .ent_err_resp_o   (ent_err_resp),
      .amo_alloc_req_o  (amo_alloc_req),
      .amo_alloc_gnt_i  (amo_alloc_gnt),
      .amo_alloc_slot_i (alloc_slot),
      .amo_alloc_meta_o (amo_alloc_meta),
      .nd_arrive_valid_o(nd_arrive_valid),
      .nd_arrive_slot_o (nd_arrive_slot),
      .excl_chk_try_o   (excl_chk_try),
      .excl_chk_valid_o (excl_chk_valid),
      .excl_chk_o       (excl_chk),
      .excl_chk_pass_i  (excl_chk_pass),
      .excl_chk_slot_i  (excl_chk_slot),
      .excl_chk_room_i  (excl_chk_room),
      .excl_drop_o      (excl_drop),
      .excl_drop_slot_o (excl_drop_slot),
      .req_valid_o      (wr_req_valid),
      .req_ready_i      (wr_req_ready),
      .req_o            (wr_req),
      .pay_o            (wr_pay),
      .pay_pop_i        (wr_pay_pop)
  );

  axl_fe_wr_resp u_wr_resp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_avail_o  (ent_avail),
      .alloc_idx_o    (ent_idx),
      .alloc_i        (ent_alloc),
      .alloc_id_i     (ent_alloc_id),
      .alloc_resp_i   (ent_alloc_resp),
      .issue_i        (ent_issue),
      .issue_idx_i    (ent_issue_idx),
      .done_i         (ent_done),
      .done_idx_i     (ent_done_idx),
      .err_i          (ent_err),
      .err_idx_i      (ent_err_idx),
      .err_resp_i     (ent_err_resp),
      .ack_valid_i    (wr_ack_valid),
      .ack_idx_i      (rsp_i.tag[EntW-1:0]),
      .ack_resp_i     (rsp_i.resp),
      .ack_exokay_i   (rsp_i.exokay),
      .amo_ack_valid_i(amo_ack_valid),
      .amo_ack_idx_i  (amo_ack_entry),
      .amo_ack_resp_i (amo_ack_resp),
      .b_valid_o      (b_valid_o),
      .b_ready_i      (b_ready_i),
      .b_o            (b_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Exclusive monitor
  // ---------------------------------------------------------------------------------------------
  // A passing exclusive write keeps its slot pinned until its bank acknowledges it, or until it
  // ends without a request. Leaving the front end in order is not enough: the bank orders only
  // requests to one line, so a later read of another line (another ID given the same slot) can
  // pass the write's S3 decision while the write is replayed, and overwrite the reservation of
  // (port, slot) the write is checked against. The slot of each exclusive write request is kept
  // per write entry (its tag) from the request's issue to its acknowledgement.
  logic [axl_fe_pkg::WrEntries-1:0] wr_excl_d;
  logic [axl_fe_pkg::WrEntries-1:0] wr_excl_q;  // entry has an exclusive request at a bank
  logic [axl_fe_pkg::WrEntries-1:0][axl_pkg::ExclSlotW-1:0] wr_excl_slot_q;  // its slot
  logic wr_excl_issue;  // an exclusive write request is taken now
  logic [EntW-1:0] wr_excl_issue_idx;  // its write entry
  logic [EntW-1:0] wr_ack_idx;  // write entry of an acknowledgement

  assign wr_excl_issue = wr_req_valid && wr_req_ready && wr_req.excl;
  assign wr_excl_issue_idx = wr_req.tag[EntW-1:0];
  assign wr_ack_idx = rsp_i.tag[EntW-1:0];

  always_comb begin : p_wr_excl
    wr_excl_d = wr_excl_q;
    if (wr_ack_valid) wr_excl_d[wr_ack_idx] = 1'b0;
    if (wr_excl_issue) wr_excl_d[wr_excl_issue_idx] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wr_excl_q
    if (!rst_ni) begin
      wr_excl_q <= '0;
    end else begin
      wr_excl_q <= wr_excl_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_wr_excl_slot
    if (wr_excl_issue) wr_excl_slot_q[wr_excl_issue_idx] <= wr_req.excl_slot;
  end

  assign excl_unpin[0] = wr_ack_valid && wr_excl_q[wr_ack_idx];
  assign excl_unpin_slot[0] = wr_excl_slot_q[wr_ack_idx];
  assign excl_unpin[1] = excl_drop;
  assign excl_unpin_slot[1] = excl_drop_slot;

  axl_fe_excl u_excl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_mode_i  (test_mode_i),
      .set_valid_i  (excl_set_valid),
      .set_i        (excl_set),
      .set_slot_o   (excl_set_slot),
      .chk_try_i    (excl_chk_try),
      .chk_valid_i  (excl_chk_valid),
      .chk_i        (excl_chk),
      .chk_pass_o   (excl_chk_pass),
      .chk_slot_o   (excl_chk_slot),
      .chk_room_o   (excl_chk_room),
      .unpin_valid_i(excl_unpin),
      .unpin_slot_i (excl_unpin_slot)
  );

  // ---------------------------------------------------------------------------------------------
  // Requests and responses
  // ---------------------------------------------------------------------------------------------
  axl_fe_req_mux #(
      .Cfg(Cfg)
  ) u_req_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .hash_mask_i (csr_i.hash_mask),
      .rd_valid_i  (rd_req_valid),
      .rd_ready_o  (rd_req_ready),
      .rd_req_i    (rd_req),
      .wr_valid_i  (wr_req_valid),
      .wr_ready_o  (wr_req_ready),
      .wr_req_i    (wr_req),
      .wr_pay_i    (wr_pay),
      .wr_pay_pop_o(wr_pay_pop),
      .req_valid_o (req_valid_o),
      .req_ready_i (req_ready_i),
      .req_o       (req_o)
  );

  // The tag kind bit routes a response; every slot and entry is reserved, so none waits.
  assign rsp_ready_o = 1'b1;
  assign rsp_is_wr = (rsp_i.tag[axl_fe_pkg::TagKindBit] == axl_fe_pkg::TagKindWr);
  assign rob_rsp_valid = rsp_valid_i && !rsp_is_wr;
  assign wr_ack_valid = rsp_valid_i && rsp_is_wr;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // A write-tagged response answers a write or an atomic; a slot-tagged one a read or an atomic.
  logic rsp_op_wr;
  logic rsp_op_rd;
  assign rsp_op_wr = (rsp_i.op == axl_pkg::AXL_OP_WRITE) ||
      (rsp_i.op == axl_pkg::AXL_OP_SPM_WRITE) || (rsp_i.op == axl_pkg::AXL_OP_ATOMIC);
  assign rsp_op_rd = (rsp_i.op == axl_pkg::AXL_OP_READ) ||
      (rsp_i.op == axl_pkg::AXL_OP_SPM_READ) || (rsp_i.op == axl_pkg::AXL_OP_ATOMIC);

  /* verilator lint_off SYNCASYNCNET */
  // One exclusive request per write entry, acknowledged once.
  `AXL_ASSERT_NEVER(a_wr_excl_twice, wr_excl_issue && wr_excl_q[wr_excl_issue_idx])
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_port, PortIdx < Cfg.NumPorts, "PortIdx beyond NumPorts")
  `AXL_ASSERT(a_rsp_src, rsp_valid_i |-> rsp_i.src == axl_pkg::axl_src_e'(PortIdx))
  `AXL_ASSERT(a_rsp_wr_op, wr_ack_valid |-> rsp_op_wr)
  `AXL_ASSERT(a_rsp_rd_op, rob_rsp_valid |-> rsp_op_rd)
  `AXL_ASSERT(a_req_src, req_valid_o |-> req_o.src == axl_pkg::axl_src_e'(PortIdx))
  `AXL_ASSERT_HANDSHAKE(a_req_hs, req_valid_o, req_ready_i, req_o)
  `AXL_ASSERT_HANDSHAKE(a_r_hs, r_valid_o, r_ready_i, {r_o, r_data_o})
  `AXL_ASSERT_HANDSHAKE(a_b_hs, b_valid_o, b_ready_i, b_o)
  `AXL_ASSERT_KNOWN(a_known, {aw_ready_o, w_ready_o, b_valid_o, ar_ready_o, r_valid_o, req_valid_o,
                              rsp_ready_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
