// Read reorder buffer of the port front end: 32 slots, one per line request in flight. This
// module is the slot control (allocation, per-ID order, pick, select register, slot attributes,
// releases, atomic acknowledgements); it holds the bypass (axl_fe_rob_byp) and the R
// generation (axl_fe_rob_rgen: line storage, beat generator, R output FIFO).
//
// A slot is reserved before its request is issued (alloc), so every response is accepted. A
// slot becomes eligible once its line has arrived and every older slot of its ID has been
// picked (predecessor pointers); a round-robin arbiter over the eligible slots picks one per
// cycle into the select register, so IDs interleave and no ID waits behind another ID's oldest
// slot. Picking is the ordering point: slots leave the select register and the generator in
// pick order, so the R beats of one ID keep request order.
// Latency: a response for the oldest slot of its ID on an idle R path bypasses the storage
// (R valid in the response cycle for a bypass candidate, one cycle later from registers
// otherwise); else eligible -> select register -> generator -> RAM read -> R FIFO.
// Handshakes: rd_alloc_*/amo_alloc_* allocation (see the ports), responses always accepted,
// R valid/ready.
`include "axl_assert.svh"

module axl_fe_rob #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned DataW = Cfg.PortDataW,
    localparam int unsigned SlotW = axl_fe_pkg::RobSlotW,
    localparam int unsigned EntW = axl_fe_pkg::WrEntryW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Allocation by the read splitter: it presents while rd_alloc_avail_o is high, and fires
    // when its request is taken (or at once for a data-less error slot).
    output logic rd_alloc_avail_o,  // the splitter may allocate
    input logic rd_alloc_present_i,  // splitter offers an allocation
    input logic rd_busy_i,  // splitter may present this cycle (a context, an AR queued or AR valid)
    input logic rd_alloc_fire_i,  // splitter allocates alloc_slot_o
    input axl_fe_pkg::rob_meta_t rd_alloc_meta_i,  // slot attributes
    // Allocation for an atomic returning data (write path); granted when the splitter has
    // nothing to present, else in the cycle after a refused atomic request, for which the
    // splitter yields (unless it holds a refused request of its own).
    input logic amo_alloc_req_i,  // atomic needs a slot
    output logic amo_alloc_gnt_o,  // atomic allocates alloc_slot_o
    input axl_fe_pkg::rob_meta_t amo_alloc_meta_i,  // slot attributes
    output logic [SlotW-1:0] alloc_slot_o,  // slot of the next allocation
    // Atomic slot whose atomic ended without a request (failed checks or WLAST), its write data
    // consumed: the slot sends SLVERR beats without data
    input logic nd_arrive_valid_i,  // the slot may send its beats
    input logic [SlotW-1:0] nd_arrive_slot_i,  // that slot
    // Line responses for reorder slots (always accepted)
    input logic rsp_valid_i,  // response for a slot
    input logic [SlotW-1:0] rsp_slot_i,  // slot (request tag)
    input axl_pkg::axl_resp_e rsp_resp_i,  // bank response
    input logic rsp_exokay_i,  // exclusive read: the bank set the reservation
    input logic [axl_pkg::WordsPerLine-1:0] rsp_poison_i,  // poisoned 64-bit words of the line
    input logic [axl_pkg::LineBits-1:0] rsp_rdata_i,  // the line
    // Release of a read burst's slot (registered), for the splitter's acceptance counters
    output logic rel_valid_o,  // a read slot was released
    output logic rel_ctx_o,  // its split context
    output logic rel_last_o,  // it was the burst's last slot
    // Acknowledgement of an atomic's write entry (one cycle after its response)
    output logic amo_ack_valid_o,  // atomic response arrived
    output logic [EntW-1:0] amo_ack_entry_o,  // its write entry
    output axl_pkg::axl_resp_e amo_ack_resp_o,  // its bank response
    // R channel
    output logic r_valid_o,  // R beat valid
    input logic r_ready_i,  // R beat taken
    output logic [DataW-1:0] r_data_o,  // RDATA
    output axl_pkg::axl_r_meta_t r_o  // RID, RRESP, RLAST
);

  import axl_fe_pkg::rob_meta_t;
  import axl_fe_pkg::rob_gen_t;

  localparam int unsigned N = axl_fe_pkg::RobSlots;
  // Bank response of a slot: resp, exokay, poison bits.
  localparam int unsigned RspRecW = 2 + 1 + axl_pkg::WordsPerLine;

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] valid_d, valid_q;  // slot reserved
  logic [N-1:0] arrived_d, arrived_q;  // line (or error) present, beats may be sent
  logic [N-1:0] picked_d, picked_q;  // slot committed to the output (select or generator)
  logic [N-1:0] pred_valid_d, pred_valid_q;  // the slot has an older unpicked slot of its ID
  logic [SlotW-1:0] pred_d[N];  // that slot: the next older slot of the same ID
  logic [SlotW-1:0] pred_q[N];
  logic [N-1:0] tail_d, tail_q;  // the slot is the youngest allocated slot of its ID
  rob_meta_t meta_raw[N];  // attributes as written at allocation
  rob_meta_t meta_q  [N];  // the same, with the data-less marking of nd_q applied
  logic [N-1:0] nd_d, nd_q;  // atomic's slot ended without a request: SLVERR, no data
  axl_pkg::axl_resp_e resp_q[N];  // bank response written at arrival
  logic [N-1:0] exokay_q;  // bank set the reservation (exclusive read), written at arrival
  logic [axl_pkg::WordsPerLine-1:0] poison_q[N];  // poisoned words, written at arrival
  logic [N-1:0] head;  // no older unpicked slot of the same ID
  logic [N-1:0] same_id;  // valid unpicked slots with the ID being allocated
  logic [N-1:0] eligible;

  // One-hot events of this cycle
  logic [N-1:0] alloc_oh;
  logic [N-1:0] rsp_oh;
  logic [N-1:0] nd_oh;
  logic [N-1:0] pick_oh;  // picked into the select register
  logic [N-1:0] byp_oh;  // sent by the bypass or the late bypass
  logic [N-1:0] rel_oh;

  // Allocation
  logic free_valid_d, free_valid_q;  // free_slot_q is free
  logic [SlotW-1:0] free_slot_d, free_slot_q;
  logic [SlotW-1:0] free_enc_idx;
  logic free_enc_valid;
  logic [N-1:0] free_oh;  // free_slot_q while free_valid_q, decoded from the registers
  logic [N-1:0] free_cand;  // free slots other than free_slot_q, from registers and releases
  logic amo_wait_d, amo_wait_q;  // an atomic was refused: the splitter yields
  logic rd_hold_d, rd_hold_q;  // the splitter presented without firing
  logic alloc_fire;
  rob_meta_t alloc_meta;

  // Select register: the picked slot's generator load
  logic sel_valid_d, sel_valid_q;
  rob_gen_t sel_d, sel_q;
  logic sel_load;
  logic [N-1:0] gnt_oh;
  logic [SlotW-1:0] gnt_idx;
  logic gnt_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  rob_meta_t gnt_meta;  // the granted slot's attributes (the generator's fields only)
  /* verilator lint_on UNUSEDSIGNAL */
  axl_pkg::axl_resp_e gnt_resp;  // its response (data-less: the stored error)

  // Bypass and R generation
  logic byp_load;  // the bypass sends a slot
  logic lb_fire;  // ... from the late bypass
  logic [DataW-1:0] byp_first_data;
  axl_pkg::axl_r_meta_t byp_first_r;
  logic byp_second_valid;
  axl_pkg::axl_r_meta_t byp_second_r;
  logic [DataW-1:0] byp_second_data_q;
  logic byp_cont_valid;
  rob_gen_t byp_cont;
  logic sel_take;  // the generator takes the select register
  logic gen_idle;  // no generator slot, no read in flight, R output FIFO empty
  logic gen_rel;  // the generator reads its slot's last beat
  /* verilator lint_off UNUSEDSIGNAL */
  rob_gen_t gen_rec;  // the generator's slot (its slot, rd, ctx and last are read)
  /* verilator lint_on UNUSEDSIGNAL */
  logic byp_rel;  // the bypass sends a slot's last beat

  // Atomic acknowledgement
  logic ack_valid_d, ack_valid_q;
  logic [EntW-1:0] ack_entry_q;
  axl_pkg::axl_resp_e ack_resp_q;

  // ---------------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------------
  // free_slot_q holds one free slot and changes only when it is allocated, so a presented
  // request keeps a stable tag. The successor is encoded from registered state and this cycle's
  // releases, free_slot_q excluded, in parallel with the allocation decision, so that the
  // allocation (which depends on the AR inputs through the splitter) only selects between
  // holding free_slot_q and taking the successor: back-to-back allocations get distinct slots,
  // and the set of candidates equals that of ~valid_d.
  assign rd_alloc_avail_o = free_valid_q && (!amo_wait_q || rd_hold_q);
  // The grant does not depend on the splitter's decision of this cycle (which depends on the AR
  // inputs): an idle splitter cannot present, and a yielding one is not offered a slot.
  assign amo_alloc_gnt_o = amo_alloc_req_i && free_valid_q &&
      (!rd_busy_i || (amo_wait_q && !rd_hold_q));
  assign alloc_fire = rd_alloc_fire_i || amo_alloc_gnt_o;
  assign alloc_meta = amo_alloc_gnt_o ? amo_alloc_meta_i : rd_alloc_meta_i;
  assign alloc_slot_o = free_slot_q;
  assign rd_hold_d = rd_alloc_present_i && !rd_alloc_fire_i;
  assign amo_wait_d = amo_alloc_req_i && !amo_alloc_gnt_o;

  axl_prio_enc #(
      .N(N)
  ) u_free_enc (
      .in_i   (free_cand),
      .idx_o  (free_enc_idx),
      .valid_o(free_enc_valid)
  );

  always_comb begin : p_free_cand
    free_oh = '0;
    if (free_valid_q) free_oh[free_slot_q] = 1'b1;
    free_cand = (~valid_q | rel_oh) & ~free_oh;
  end

  always_comb begin : p_free_slot
    free_valid_d = free_valid_q;
    free_slot_d  = free_slot_q;
    if (alloc_fire || !free_valid_q) begin
      free_valid_d = free_enc_valid;
      free_slot_d  = free_enc_idx;
    end
  end

  always_comb begin : p_events
    alloc_oh = '0;
    rsp_oh   = '0;
    nd_oh    = '0;
    if (alloc_fire) alloc_oh[free_slot_q] = 1'b1;
    if (rsp_valid_i) rsp_oh[rsp_slot_i] = 1'b1;
    if (nd_arrive_valid_i) nd_oh[nd_arrive_slot_i] = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Slot vectors and the per-ID order (predecessor pointers)
  // ---------------------------------------------------------------------------------------------
  // A splitter slot without data (error burst) may send at once; an atomic's data-less slot
  // waits for the atomic's write data (nd_arrive).
  assign valid_d = (valid_q | alloc_oh) & ~rel_oh;
  assign picked_d = (picked_q | pick_oh | byp_oh) & ~rel_oh;
  assign arrived_d = (arrived_q | rsp_oh | nd_oh |
                      (alloc_oh & {N{rd_alloc_fire_i && rd_alloc_meta_i.no_data}})) & ~rel_oh;

  always_comb begin : p_same_id
    for (int unsigned j = 0; j < N; j++) begin
      same_id[j] = valid_q[j] && !picked_q[j] && (meta_q[j].id == alloc_meta.id);
    end
  end

  // Per-ID order by predecessor pointers: each slot points to the next older slot of its ID
  // that was not yet picked when it was allocated (pred_q, valid in pred_valid_q), found as the
  // one valid unpicked slot of the ID that is its ID's youngest (tail_q). Slots of one ID are
  // picked oldest first (only a head slot is eligible or bypasses), so when a slot's
  // predecessor is picked every older slot of its ID is, and the slot becomes a head in the
  // next cycle. The pointer of the free slot is written in every cycle, not only in the cycle it
  // is allocated: the pointer of a slot that is not reserved is read by nothing (eligible and
  // the bypass need a reserved slot), so the write enable is the registered free-slot decode
  // and does not wait for the allocation decision. A predecessor picked in this cycle is none.
  logic [N-1:0] pick_now;  // slots picked in this cycle (select, bypass, late bypass)
  logic [N-1:0] pred_oh;  // the free slot's predecessor, one-hot
  logic [SlotW-1:0] pred_enc;

  assign pick_now = pick_oh | byp_oh;
  assign pred_oh  = same_id & tail_q & ~pick_now;

  axl_onehot_enc #(
      .N(N)
  ) u_pred_enc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(pred_oh),
      .idx_o   (pred_enc)
  );

  always_comb begin : p_pred
    for (int unsigned s = 0; s < N; s++) begin
      if (free_oh[s]) begin
        pred_valid_d[s] = (pred_oh != '0);
        pred_d[s] = pred_enc;
      end else begin
        pred_valid_d[s] = pred_valid_q[s] && !pick_now[pred_q[s]];
        pred_d[s] = pred_q[s];
      end
      head[s] = !pred_valid_q[s];
    end
  end

  // The allocated slot becomes its ID's youngest; the previous youngest of that ID no longer is.
  assign tail_d   = (tail_q & ~(same_id &{N{alloc_fire}})) | alloc_oh;

  assign eligible = valid_q & arrived_q & ~picked_q & head;

  // ---------------------------------------------------------------------------------------------
  // Pick and select register
  // ---------------------------------------------------------------------------------------------
  axl_rr_arb #(
      .N(N)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (sel_load),
      .gnt_o      (gnt_oh),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // The late bypass takes the output path in place of a pick (its slot is eligible then).
  assign sel_load = gnt_valid && (!sel_valid_q || sel_take) && !lb_fire;
  assign pick_oh = sel_load ? gnt_oh : '0;
  assign gnt_meta = meta_q[gnt_idx];
  assign gnt_resp = gnt_meta.no_data ? gnt_meta.err_resp : axl_fe_pkg::beat_resp(
      resp_q[gnt_idx], gnt_meta.excl && exokay_q[gnt_idx]
  );

  // The select register holds the picked slot's generator load: its first beat's offset, its
  // beats, its poison bits and its response (bank error, else EXOKAY for an exclusive read whose
  // bank answered exokay, else OKAY; the stored error for a data-less slot).
  assign sel_valid_d = sel_load || (sel_valid_q && !sel_take);

  always_comb begin : p_sel
    sel_d = '{
        slot: gnt_idx,
        addr: gnt_meta.offset,
        left: gnt_meta.beats,
        size: gnt_meta.size,
        wmask: gnt_meta.wrap_mask,
        id: gnt_meta.id,
        resp: gnt_resp,
        poison: gnt_meta.no_data ? '0 : poison_q[gnt_idx],
        last: gnt_meta.last,
        nodata: gnt_meta.no_data,
        rd: gnt_meta.rd,
        ctx: gnt_meta.ctx
    };
  end

  axl_cg_reg #(
      .Width($bits(rob_gen_t))
  ) u_sel_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(sel_load),
      .d_i(sel_d),
      .q_o(sel_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Bypass and R generation
  // ---------------------------------------------------------------------------------------------
  axl_fe_rob_byp #(
      .Cfg(Cfg)
  ) u_byp (
      .clk_i            (clk_i),
      .test_mode_i      (test_mode_i),
      .rst_ni           (rst_ni),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_slot_i       (rsp_slot_i),
      .rsp_resp_i       (rsp_resp_i),
      .rsp_exokay_i     (rsp_exokay_i),
      .rsp_poison_i     (rsp_poison_i),
      .rsp_rdata_i      (rsp_rdata_i),
      .nd_arrive_valid_i(nd_arrive_valid_i),
      .nd_arrive_slot_i (nd_arrive_slot_i),
      .valid_i          (valid_q),
      .arrived_i        (arrived_q),
      .picked_i         (picked_q),
      .head_i           (head),
      .meta_i           (meta_q),
      .resp_i           (resp_q),
      .exokay_i         (exokay_q),
      .poison_i         (poison_q),
      .out_idle_i       (gen_idle && !sel_valid_q),
      .eligible_any_i   (eligible != '0),
      .load_o           (byp_load),
      .lb_fire_o        (lb_fire),
      .pick_oh_o        (byp_oh),
      .first_data_o     (byp_first_data),
      .first_r_o        (byp_first_r),
      .second_valid_o   (byp_second_valid),
      .second_r_o       (byp_second_r),
      .second_data_q_o  (byp_second_data_q),
      .cont_valid_o     (byp_cont_valid),
      .cont_o           (byp_cont)
  );

  axl_fe_rob_rgen #(
      .Cfg(Cfg)
  ) u_rgen (
      .clk_i              (clk_i),
      .test_mode_i        (test_mode_i),
      .rst_ni             (rst_ni),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_slot_i         (rsp_slot_i),
      .rsp_rdata_i        (rsp_rdata_i),
      .sel_valid_i        (sel_valid_q),
      .sel_i              (sel_q),
      .sel_take_o         (sel_take),
      .byp_load_i         (byp_load),
      .byp_first_data_i   (byp_first_data),
      .byp_first_r_i      (byp_first_r),
      .byp_second_valid_i (byp_second_valid),
      .byp_second_r_i     (byp_second_r),
      .byp_second_data_q_i(byp_second_data_q),
      .byp_cont_valid_i   (byp_cont_valid),
      .byp_cont_i         (byp_cont),
      .idle_o             (gen_idle),
      .rel_valid_o        (gen_rel),
      .gen_o              (gen_rec),
      .r_valid_o          (r_valid_o),
      .r_ready_i          (r_ready_i),
      .r_data_o           (r_data_o),
      .r_o                (r_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------------------------
  // A slot is released when its last beat is read (or bypassed), so it can be reallocated in
  // the next cycle; its line is never needed again. The bypass needs an idle generator, so the
  // two never release in one cycle; a bypassed slot without a third beat is released at once.
  assign byp_rel = byp_load && !byp_cont_valid;

  always_comb begin : p_release
    rel_oh = '0;
    if (gen_rel) rel_oh[gen_rec.slot] = 1'b1;
    if (byp_rel) rel_oh = rel_oh | byp_oh;
  end

  // Release of a read burst's slot toward the splitter, registered.
  logic rel_valid_d, rel_valid_q;
  logic rel_ctx_d, rel_ctx_q;
  logic rel_last_d, rel_last_q;

  always_comb begin : p_rel_rd
    rel_valid_d = 1'b0;
    rel_ctx_d   = rel_ctx_q;
    rel_last_d  = rel_last_q;
    if (gen_rel) begin
      rel_valid_d = gen_rec.rd;
      rel_ctx_d   = gen_rec.ctx;
      rel_last_d  = gen_rec.last;
    end else if (byp_rel) begin
      rel_valid_d = byp_cont.rd;
      rel_ctx_d   = byp_cont.ctx;
      rel_last_d  = byp_cont.last;
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_ctx_o = rel_ctx_q;
  assign rel_last_o = rel_last_q;

  // ---------------------------------------------------------------------------------------------
  // Atomic acknowledgement: the response of an atomic also completes its write entry
  // ---------------------------------------------------------------------------------------------
  assign ack_valid_d = rsp_valid_i && meta_q[rsp_slot_i].atomic;
  assign amo_ack_valid_o = ack_valid_q;
  assign amo_ack_entry_o = ack_entry_q;
  assign amo_ack_resp_o = ack_resp_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q      <= '0;
      arrived_q    <= '0;
      picked_q     <= '0;
      pred_valid_q <= '0;
      tail_q       <= '0;
      for (int unsigned s = 0; s < N; s++) begin
        pred_q[s] <= '0;
      end
      nd_q         <= '0;
      free_valid_q <= 1'b0;
      free_slot_q  <= '0;
      amo_wait_q   <= 1'b0;
      rd_hold_q    <= 1'b0;
      sel_valid_q  <= 1'b0;
      ack_valid_q  <= 1'b0;
      rel_valid_q  <= 1'b0;
      rel_ctx_q    <= 1'b0;
      rel_last_q   <= 1'b0;
    end else begin
      valid_q      <= valid_d;
      arrived_q    <= arrived_d;
      picked_q     <= picked_d;
      pred_valid_q <= pred_valid_d;
      tail_q       <= tail_d;
      for (int unsigned s = 0; s < N; s++) begin
        pred_q[s] <= pred_d[s];
      end
      nd_q         <= nd_d;
      free_valid_q <= free_valid_d;
      free_slot_q  <= free_slot_d;
      amo_wait_q   <= amo_wait_d;
      rd_hold_q    <= rd_hold_d;
      sel_valid_q  <= sel_valid_d;
      ack_valid_q  <= ack_valid_d;
      rel_valid_q  <= rel_valid_d;
      rel_ctx_q    <= rel_ctx_d;
      rel_last_q   <= rel_last_d;
    end
  end

  // Slot attributes and the bank response: one clock-gated group per slot and kind, so the
  // allocation and the response tag each drive one gate enable per slot. An atomic that ended
  // without a request (nd_arrive) is marked in nd_q, which overrides three fields.
  assign nd_d = (nd_q & ~alloc_oh) | nd_oh;

  for (genvar s = 0; s < N; s++) begin : gen_slot
    logic [RspRecW-1:0] rsp_rec_q;

    axl_cg_reg #(
        .Width($bits(rob_meta_t))
    ) u_meta (
        .clk_i(clk_i),
        .test_mode_i(test_mode_i),
        .en_i(alloc_oh[s]),
        .d_i(alloc_meta),
        .q_o(meta_raw[s])
    );

    axl_cg_reg #(
        .Width(RspRecW)
    ) u_rsp (
        .clk_i(clk_i),
        .test_mode_i(test_mode_i),
        .en_i(rsp_oh[s]),
        .d_i({rsp_resp_i, rsp_exokay_i, rsp_poison_i}),
        .q_o(rsp_rec_q)
    );

    assign resp_q[s]   = axl_pkg::axl_resp_e'(rsp_rec_q[RspRecW-1-:2]);
    assign exokay_q[s] = rsp_rec_q[axl_pkg::WordsPerLine];
    assign poison_q[s] = rsp_rec_q[axl_pkg::WordsPerLine-1:0];

    always_comb begin : p_meta_view
      meta_q[s] = meta_raw[s];
      if (nd_q[s]) begin
        meta_q[s].no_data  = 1'b1;
        meta_q[s].err_resp = axl_pkg::AXL_RESP_SLVERR;
        meta_q[s].atomic   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_ack_data
    if (ack_valid_d) begin
      ack_entry_q <= meta_q[rsp_slot_i].wr_entry;
      ack_resp_q  <= rsp_resp_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The slot named by nd_arrive is an atomic's slot that has not been released.
  logic nd_slot_ok;
  assign nd_slot_ok = valid_q[nd_arrive_slot_i] && !arrived_q[nd_arrive_slot_i] &&
      (meta_q[nd_arrive_slot_i].no_data || meta_q[nd_arrive_slot_i].atomic);

  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_tag, SlotW < axl_pkg::ReqTagW, "reorder slot does not fit the tag")

  // Allocation: one allocator per cycle, only into a free slot, never without a free slot.
  `AXL_ASSERT_NEVER(a_alloc_two, rd_alloc_fire_i && amo_alloc_gnt_o)
  `AXL_ASSERT(a_alloc_free, alloc_fire |-> free_valid_q && !valid_q[free_slot_q])
  `AXL_ASSERT(a_rd_fire_present, rd_alloc_fire_i |-> rd_alloc_present_i)
  `AXL_ASSERT(a_rd_present_avail, rd_alloc_present_i |-> rd_alloc_avail_o)
  `AXL_ASSERT(a_free_stable, free_valid_q && !alloc_fire |=> $stable(free_slot_q))
  // A slot gets exactly one response, only while reserved, never for a data-less slot.
  `AXL_ASSERT(
      a_rsp_slot,
      rsp_valid_i |-> valid_q[rsp_slot_i] && !arrived_q[rsp_slot_i] && !meta_q[rsp_slot_i].no_data)
  `AXL_ASSERT(a_nd_slot, nd_arrive_valid_i |-> nd_slot_ok)
  // Picks and releases are one-hot; a picked slot has no older unpicked slot of its ID.
  `AXL_ASSERT_ONEHOT0(a_pick_onehot, pick_oh)
  `AXL_ASSERT_ONEHOT0(a_rel_onehot, rel_oh)
  `AXL_ASSERT_ONEHOT0(a_byp_onehot, byp_oh)
  `AXL_ASSERT_NEVER(a_pick_byp, (pick_oh != '0) && byp_load)
  `AXL_ASSERT(a_byp_pick_oh, byp_load |-> (byp_oh != '0) && ((byp_oh & ~valid_q) == '0))
  `AXL_ASSERT_NEVER(a_rel_two, gen_rel && byp_rel)
  `AXL_ASSERT_NEVER(a_pick_dep, (pick_oh & ~head) != '0)
  // A reserved slot's predecessor is a reserved, unpicked slot of the same ID.
  for (genvar s = 0; s < N; s++) begin : gen_chk_pred
    `AXL_ASSERT(a_pred_slot,
                valid_q[s] && pred_valid_q[s] |-> valid_q[pred_q[s]] &&
                !picked_q[pred_q[s]] && (meta_q[pred_q[s]].id == meta_q[s].id))
  end
  `AXL_ASSERT_NEVER(a_rel_unpicked, (rel_oh & ~(picked_q | byp_oh)) != '0)
  `AXL_ASSERT_NEVER(a_picked_invalid, (picked_q & ~valid_q) != '0)
  `AXL_ASSERT_KNOWN(a_known, {amo_ack_valid_o, rd_alloc_avail_o, amo_alloc_gnt_o})

`ifndef AXL_ASSERT_OFF
  // In-order check per ID, independent of the predecessor pointers: every allocation gets a
  // sequence number; when a slot is released, no reserved slot of the same ID may be older (the
  // signed 32-bit difference tells the age).
  logic [31:0] chk_seq_q;
  logic [31:0] chk_slot_seq_q[N];
  logic [N-1:0] chk_older;
  logic [SlotW-1:0] chk_rel_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_seq
    if (!rst_ni) begin
      chk_seq_q <= '0;
    end else if (alloc_fire) begin
      chk_seq_q <= chk_seq_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i) begin : p_chk_slot_seq
    if (alloc_fire) chk_slot_seq_q[free_slot_q] <= chk_seq_q;
  end

  always_comb begin : p_chk_rel_slot
    chk_rel_slot = gen_rec.slot;
    for (int unsigned s = 0; s < N; s++) begin
      if (!gen_rel && byp_oh[s]) chk_rel_slot = SlotW'(s);
    end
  end

  always_comb begin : p_chk_older
    for (int unsigned j = 0; j < N; j++) begin
      chk_older[j] = valid_q[j] && (meta_q[j].id == meta_q[chk_rel_slot].id) &&
          ($signed(chk_slot_seq_q[chk_rel_slot] - chk_slot_seq_q[j]) > 0) &&
          (SlotW'(j) != chk_rel_slot);
    end
  end

  `AXL_ASSERT_NEVER(a_in_order_per_id, (rel_oh != '0) && (chk_older != '0))
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
