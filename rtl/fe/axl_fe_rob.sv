// Read reorder buffer of the port front end: 32 slots, one per line request in flight, with
// the slot control, the line storage and the R beat generator.
//
// A slot is reserved before its request is issued (alloc), so every response is accepted. A
// slot becomes eligible once its line has arrived and every older slot of its ID has been
// picked; a round-robin arbiter over the eligible slots picks one per cycle into the select
// register, so IDs interleave and no ID waits behind another ID's oldest slot. The beat
// generator reads one beat per cycle from the line storage (two two-port RAMs, each holding
// half of every slot's line) into a two-entry R output FIFO. Picking is the ordering point:
// slots leave the select register and the generator in pick order, so the R beats of one ID keep
// request order.
// Latency: a response for the oldest slot of its ID on an idle R path bypasses the storage: its
// first beat passes the R output FIFO (fall-through when empty) in the response cycle when the
// slot is a bypass candidate, else in the next cycle from registers (late bypass). Otherwise:
// eligible -> select register -> generator -> RAM read -> R FIFO.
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

  localparam int unsigned N = axl_fe_pkg::RobSlots;
  localparam int unsigned OffW = axl_pkg::OffW;
  localparam int unsigned CntW = axl_fe_pkg::BeatCntW;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatLog = $clog2(BeatBytes);
  localparam int unsigned BeatsPerLine = axl_pkg::LineBytes / BeatBytes;
  localparam int unsigned BeatIdxW = $clog2(BeatsPerLine);
  localparam int unsigned OutDepth = 2;  // R output FIFO entries
  localparam int unsigned OutCntW = $clog2(OutDepth + 32'd1);  // count_o width
  localparam int unsigned OutW = DataW + unsigned'($bits(axl_pkg::axl_r_meta_t));
  localparam logic [CntW-1:0] OneBeat = CntW'(1'b1);
  // Bank response of a slot: resp, exokay, poison bits.
  localparam int unsigned RspRecW = 2 + 1 + axl_pkg::WordsPerLine;
  // Bypass candidate registers (see "Bypass").
  localparam int unsigned NumCand = 8;
  localparam int unsigned CandW = $clog2(NumCand);
  // Generator payload: slot, addr, size, wmask, id, resp, poison, last, nodata, rd, ctx.
  localparam int unsigned GenPoisonLsb = 4;
  localparam int unsigned GenRecW = SlotW + OffW + 3 + OffW + axl_pkg::IdW + 2 +
      axl_pkg::WordsPerLine + GenPoisonLsb;
  // Select register payload: slot, attributes, response, poison bits.
  localparam int unsigned SelRecW = SlotW + unsigned'($bits(
      rob_meta_t
  )) + 2 + axl_pkg::WordsPerLine;
  // Line storage: RamParts arrays of RamW bits per slot, each over the 4,096 bits up to which
  // the RAM wrapper keeps an array in flops, so that both go onto two-port macros; a beat is
  // read from the one array that holds it. One array per beat position (32 x 128 bits on a
  // 128-bit port) would stay in flops.
  localparam int unsigned RamParts = 2;
  localparam int unsigned RamW = axl_pkg::LineBits / RamParts;
  localparam int unsigned RamIdxW = $clog2(RamParts);  // high bits of a beat index
  localparam bit RamPartsOk = (RamParts >= 2) && (RamParts <= BeatsPerLine) &&
      ((32'd1 << RamIdxW) == RamParts);

  // A beat answers SLVERR when a poisoned 64-bit word overlaps its bytes: the words from the
  // beat's address to the end of its aligned transfer (one word, two for a 16-byte beat).
  function automatic logic beat_poisoned(logic [axl_pkg::WordsPerLine-1:0] poison,
                                         logic [OffW-1:0] addr, logic [2:0] size);
    logic [OffW-4:0] lo_word;
    logic [OffW-4:0] hi_word;
    logic [OffW-1:0] unused_addr;
    unused_addr = addr;
    lo_word = unused_addr[OffW-1:3];
    hi_word = lo_word | axl_fe_pkg::size_mask(size) [OffW-1:3];
    return poison[lo_word] || poison[hi_word];
  endfunction

  // Response of a beat: SLVERR when poisoned, else the slot's response.
  function automatic axl_pkg::axl_resp_e poison_resp(axl_pkg::axl_resp_e resp, logic poisoned);
    return poisoned ? axl_pkg::AXL_RESP_SLVERR : resp;
  endfunction

  // Final response of a beat: a bank error wins; an exclusive read whose bank set the
  // reservation turns OKAY into EXOKAY.
  function automatic axl_pkg::axl_resp_e beat_resp(axl_pkg::axl_resp_e bank, logic excl);
    if (bank != axl_pkg::AXL_RESP_OKAY) return bank;
    return excl ? axl_pkg::AXL_RESP_EXOKAY : axl_pkg::AXL_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] valid_d, valid_q;  // slot reserved
  logic [N-1:0] arrived_d, arrived_q;  // line (or error) present, beats may be sent
  logic [N-1:0] picked_d, picked_q;  // slot committed to the output (select or generator)
  logic [N-1:0][N-1:0] dep_d, dep_q;  // dep[s][j]: j is an older unpicked slot of s's ID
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
  logic [N-1:0] pick_oh;
  logic [N-1:0] byp_oh;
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

  // Select register
  logic sel_valid_d, sel_valid_q;
  logic [SlotW-1:0] sel_slot_d, sel_slot_q;
  rob_meta_t sel_meta_d, sel_meta_q;
  axl_pkg::axl_resp_e sel_resp_d, sel_resp_q;
  logic [axl_pkg::WordsPerLine-1:0] sel_poison_d, sel_poison_q;
  logic sel_load;
  logic [N-1:0] gnt_oh;
  logic [SlotW-1:0] gnt_idx;
  logic gnt_valid;

  // Beat generator
  logic gen_active_d, gen_active_q;
  logic [SlotW-1:0] gen_slot_d, gen_slot_q;
  logic [OffW-1:0] gen_addr_d, gen_addr_q;  // byte offset of the next beat in the line
  logic [CntW-1:0] gen_left_d, gen_left_q;  // beats left in the slot
  logic [2:0] gen_size_d, gen_size_q;
  logic [OffW-1:0] gen_wmask_d, gen_wmask_q;
  logic [axl_pkg::IdW-1:0] gen_id_d, gen_id_q;
  axl_pkg::axl_resp_e gen_resp_d, gen_resp_q;
  logic [axl_pkg::WordsPerLine-1:0] gen_poison_d, gen_poison_q;
  logic gen_last_d, gen_last_q;  // the slot ends the burst
  logic gen_nodata_d, gen_nodata_q;
  logic gen_rd_d, gen_rd_q;  // the slot belongs to a read burst
  logic gen_ctx_d, gen_ctx_q;  // its split context
  logic gen_issue;  // a beat is read this cycle
  logic gen_final;  // ... and it is the slot's last beat
  logic gen_take_sel;  // the generator loads the select register
  logic [BeatIdxW-1:0] gen_beat;

  // RAM read in flight (data in the next cycle)
  logic infl_d, infl_q;
  logic [BeatIdxW-1:0] infl_beat_d, infl_beat_q;
  axl_pkg::axl_r_meta_t infl_meta_d, infl_meta_q;
  logic infl_nodata_d, infl_nodata_q;
  logic infl_byp_d, infl_byp_q;  // the beat in flight is the bypassed slot's second beat
  logic [DataW-1:0] infl_data_q;  // that beat, captured from the response
  logic [RamParts-1:0][RamW-1:0] ram_rdata;  // last read of each array
  typedef logic [BeatsPerLine-1:0][DataW-1:0] line_beats_t;
  line_beats_t ram_beats;  // the same bits, by beat position

  // Bypass of a response to the R output FIFO
  // A response never answers a data-less slot (asserted below): the bypass ignores no_data and
  // err_resp.
  /* verilator lint_off UNUSEDSIGNAL */
  rob_meta_t byp_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic byp_fire;
  logic byp_more;  // the bypassed slot has a second beat (captured with the first)
  logic byp_gen;  // ... and a third, left to the generator
  logic [OffW-1:0] byp_addr1;  // offset of the second beat
  logic [OffW-1:0] byp_addr2;  // offset of the third beat
  logic [DataW-1:0] byp_data1;
  axl_pkg::axl_resp_e byp_resp;
  logic [DataW-1:0] byp_data;
  axl_pkg::axl_r_meta_t byp_r;  // R fields of the bypassed first beat
  logic [BeatsPerLine-1:0][DataW-1:0] rsp_beats;
  logic [NumCand-1:0] byp_sel;  // cand_hit, masked in a cycle of the late bypass

  // Late bypass: a response that finds the output path idle but is no ready candidate has its
  // first two beats captured (the beat positions by a select of its slot's attributes by the
  // tag, into registers only) and goes to R from them in the next cycle, from registered state.
  logic lb_cap;  // this cycle's response is captured for the late bypass
  logic lb_q;  // a response was captured in the previous cycle
  logic [SlotW-1:0] lb_slot_q;  // its slot
  logic [DataW-1:0] lb_data_q;  // its first beat
  logic [DataW-1:0] lb_data1;  // second beat of this cycle's response
  /* verilator lint_off UNUSEDSIGNAL */
  rob_meta_t rsp_meta;  // attributes of this cycle's response's slot
  logic [OffW-1:0] rsp_addr1;  // offset of its second beat
  logic lb_fire;  // the captured response goes to R now
  logic [N-1:0] lb_oh;
  rob_meta_t lb_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  axl_pkg::axl_resp_e lb_resp;
  logic lb_more;  // the slot has a second beat (captured)
  logic lb_gen;  // ... and a third, left to the generator
  logic [OffW-1:0] lb_addr1;
  logic [OffW-1:0] lb_addr2;
  axl_pkg::axl_r_meta_t lb_r;  // R fields of its first beat

  // Bypass candidates: NumCand slots whose responses may bypass the line storage, each with a
  // copy of its attributes, so that the response's way to the R channel selects nothing by the
  // response's tag.
  logic [NumCand-1:0] cand_valid_d, cand_valid_q;  // the slot is reserved, its response due
  logic [SlotW-1:0] cand_slot_d[NumCand];
  logic [SlotW-1:0] cand_slot_q[NumCand];
  rob_meta_t cand_meta_q[NumCand];
  logic [N-1:0] cand_slots;  // slots held by a candidate register
  logic [NumCand-1:0] cand_hit;  // this cycle's response is the candidate's
  logic [NumCand-1:0] cand_ready;  // the candidate has no older unpicked slot of its ID
  logic [NumCand-1:0] cand_clear;  // its response arrives, or its slot will get none
  logic [NumCand-1:0] cand_free;  // the register may take a new candidate
  logic [NumCand-1:0] cand_evict;  // it holds a slot with an older unpicked slot of its ID
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CandW:0] wait_k_idx;  // register for the waiting slot: free ones first, then evictable
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumCand-1:0] cand_ld_wait;  // it takes the waiting slot wait_idx
  logic [NumCand-1:0] cand_ld_alloc;  // it takes the slot allocated now
  logic [CandW-1:0] free_k;  // first free register
  logic free_k_any;
  logic [CandW-1:0] free_k2;  // first free register after free_k
  logic free_k2_any;
  logic [N-1:0] wait_vec;  // reserved head slots that wait for a response, no candidate
  logic [SlotW-1:0] wait_idx;
  logic wait_any;
  logic byp_idle;  // output path idle

  // R output FIFO
  logic out_push;
  logic out_in_ready;
  logic [OutW-1:0] out_in;
  logic [OutW-1:0] out_data;
  logic [OutCntW-1:0] out_count;
  logic out_pop;
  logic out_credit;
  logic [DataW-1:0] push_data;
  axl_pkg::axl_r_meta_t push_meta;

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
  // Slot vectors and the ordering matrix
  // ---------------------------------------------------------------------------------------------
  // A splitter slot without data (error burst) may send at once; an atomic's data-less slot
  // waits for the atomic's write data (nd_arrive).
  assign valid_d = (valid_q | alloc_oh) & ~rel_oh;
  assign picked_d = (picked_q | pick_oh | byp_oh | lb_oh) & ~rel_oh;
  assign arrived_d = (arrived_q | rsp_oh | nd_oh |
                      (alloc_oh & {N{rd_alloc_fire_i && rd_alloc_meta_i.no_data}})) & ~rel_oh;

  always_comb begin : p_same_id
    for (int unsigned j = 0; j < N; j++) begin
      same_id[j] = valid_q[j] && !picked_q[j] && (meta_q[j].id == alloc_meta.id);
    end
  end

  // A slot's row holds the older slots of its ID that are not yet picked; picking a slot clears
  // its column, so the next slot of the same ID becomes eligible in the following cycle. The row
  // of the free slot is written in every cycle, not only in the cycle it is allocated: the row
  // of a slot that is not reserved is read by nothing (eligible and the bypass need a reserved
  // slot), so the write enable is the registered free-slot decode and does not wait for the
  // allocation decision.
  always_comb begin : p_dep
    for (int unsigned s = 0; s < N; s++) begin
      if (free_oh[s]) begin
        dep_d[s] = same_id & ~pick_oh & ~byp_oh & ~lb_oh;
      end else begin
        dep_d[s] = dep_q[s] & ~pick_oh & ~byp_oh & ~lb_oh;
      end
      head[s] = (dep_q[s] == '0);
    end
  end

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
  assign sel_load = gnt_valid && (!sel_valid_q || gen_take_sel) && !lb_fire;
  assign pick_oh  = sel_load ? gnt_oh : '0;

  always_comb begin : p_sel
    sel_valid_d  = sel_valid_q;
    sel_slot_d   = sel_slot_q;
    sel_meta_d   = sel_meta_q;
    sel_resp_d   = sel_resp_q;
    sel_poison_d = sel_poison_q;
    if (sel_load) begin
      sel_valid_d = 1'b1;
      sel_slot_d = gnt_idx;
      sel_meta_d = meta_q[gnt_idx];
      sel_poison_d = meta_q[gnt_idx].no_data ? '0 : poison_q[gnt_idx];
      sel_resp_d = meta_q[gnt_idx].no_data ? meta_q[gnt_idx].err_resp :
          beat_resp(resp_q[gnt_idx], meta_q[gnt_idx].excl && exokay_q[gnt_idx]);
    end else if (gen_take_sel) begin
      sel_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------------------------
  // Only a candidate's response bypasses: NumCand registers each hold a reserved slot that
  // waits for its response, with a copy of its attributes. Only on an idle output path: nothing
  // picked, nothing eligible, no read in flight, an empty output FIFO, and no older unpicked
  // slot of its ID. Its first beat goes straight into the R output FIFO and its second beat
  // into the in-flight register (pushed in the next cycle), so the generator's first RAM read,
  // one cycle after the line is written, follows without a gap. Every condition but the tag
  // compares comes from registers, and the response's attributes are an AND-OR of the
  // candidates' registers by the compares.
  // A register is free when empty, or when its slot's response arrives, its atomic ends without
  // a request, or its slot is seen arrived (a response in the cycle it was chosen). Per cycle the
  // first free register takes the lowest reserved head slot that waits for its response and is
  // no candidate (registered state; its attributes by a select of the slot registers), and the
  // next free one the slot allocated now (not data-less).
  always_comb begin : p_cand_state
    cand_slots = '0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      cand_hit[k] = rsp_valid_i && cand_valid_q[k] && (rsp_slot_i == cand_slot_q[k]);
      cand_ready[k] = cand_valid_q[k] && head[cand_slot_q[k]];
      cand_clear[k] = cand_valid_q[k] && (cand_hit[k] || arrived_q[cand_slot_q[k]] ||
                                          (nd_arrive_valid_i && (nd_arrive_slot_i ==
                                                                 cand_slot_q[k])));
      cand_free[k] = !cand_valid_q[k] || cand_clear[k];
      cand_evict[k] = cand_valid_q[k] && !cand_clear[k] && !head[cand_slot_q[k]];
      if (cand_valid_q[k]) cand_slots[cand_slot_q[k]] = 1'b1;
    end
  end

  always_comb begin : p_wait_vec
    for (int unsigned s = 0; s < N; s++) begin
      wait_vec[s] = valid_q[s] && !arrived_q[s] && head[s] && !meta_q[s].no_data && !cand_slots[s];
    end
  end

  axl_prio_enc #(
      .N(N)
  ) u_wait_enc (
      .in_i   (wait_vec),
      .idx_o  (wait_idx),
      .valid_o(wait_any)
  );

  // The waiting slot takes a free register, else one whose slot has an older unpicked slot of
  // its ID (that slot returns to the waiting set once it is a head slot); the allocated slot
  // takes only a free register.
  axl_prio_enc #(
      .N(2 * NumCand)
  ) u_cand_free_enc (
      .in_i   ({cand_evict, cand_free}),
      .idx_o  (wait_k_idx),
      .valid_o(free_k_any)
  );

  assign free_k = wait_k_idx[CandW-1:0];

  axl_prio_enc #(
      .N(NumCand)
  ) u_cand_free2_enc (
      .in_i   (cand_free & ~(NumCand'(wait_any && free_k_any) << free_k)),
      .idx_o  (free_k2),
      .valid_o(free_k2_any)
  );

  always_comb begin : p_cand
    for (int unsigned k = 0; k < NumCand; k++) begin
      cand_ld_wait[k] = wait_any && free_k_any && (free_k == CandW'(k));
      cand_ld_alloc[k] = alloc_fire && !alloc_meta.no_data && free_k2_any && (free_k2 == CandW'(k));
      cand_valid_d[k] = (cand_valid_q[k] && !cand_clear[k]) || cand_ld_wait[k] || cand_ld_alloc[k];
      cand_slot_d[k] = cand_slot_q[k];
      if (cand_ld_wait[k]) begin
        cand_slot_d[k] = wait_idx;
      end else if (cand_ld_alloc[k]) begin
        cand_slot_d[k] = free_slot_q;
      end
    end
  end

  for (genvar k = 0; k < NumCand; k++) begin : gen_cand
    axl_cg_reg #(
        .Width($bits(rob_meta_t))
    ) u_cand_meta (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (cand_ld_wait[k] || cand_ld_alloc[k]),
        .d_i        (cand_ld_wait[k] ? meta_q[wait_idx] : alloc_meta),
        .q_o        (cand_meta_q[k])
    );
  end

  // In a late bypass cycle, a response that hits a candidate does not bypass (the slot being
  // sent is eligible, so the path is not idle); byp_sel keeps it off the shared first beat.
  assign byp_sel = cand_hit & {NumCand{!lb_fire}};

  always_comb begin : p_byp_meta
    byp_meta = '0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      if (byp_sel[k]) byp_meta = byp_meta | cand_meta_q[k];
    end
  end

  assign byp_idle = !gen_active_q && !sel_valid_q && (eligible == '0) && !infl_q &&
      (out_count == '0);
  assign byp_fire = ((cand_hit & cand_ready) != '0) && byp_idle;
  assign byp_more = (byp_meta.beats != OneBeat);
  assign byp_gen = byp_more && (byp_meta.beats != OneBeat + OneBeat);
  assign byp_addr1 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(byp_meta.offset), byp_meta.size, axl_fe_pkg::PageW'(byp_meta.wrap_mask)
  ) [OffW-1:0];
  assign byp_addr2 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(byp_addr1), byp_meta.size, axl_fe_pkg::PageW'(byp_meta.wrap_mask)
  ) [OffW-1:0];
  assign byp_data1 = rsp_beats[byp_addr1[OffW-1:BeatLog]];
  assign byp_resp = beat_resp(rsp_resp_i, byp_meta.excl && rsp_exokay_i);
  for (genvar b = 0; b < BeatsPerLine; b++) begin : gen_rsp_beats
    assign rsp_beats[b] = rsp_rdata_i[b*DataW+:DataW];
  end
  // The first beat and its R fields are formed per candidate from its own registers, in
  // parallel with the tag compares, and only then selected by them.
  always_comb begin : p_byp_first
    byp_data = '0;
    byp_r = '0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      axl_pkg::axl_r_meta_t r_k;
      r_k = '{
          id: cand_meta_q[k].id,
          resp:
          poison_resp
          (
            beat_resp
            (
              rsp_resp_i, cand_meta_q[k].excl && rsp_exokay_i
            ),
            beat_poisoned
            (
              rsp_poison_i, cand_meta_q[k].offset, cand_meta_q[k].size)
          ),
          last: cand_meta_q[k].last && (cand_meta_q[k].beats == OneBeat)
      };
      if (byp_sel[k]) begin
        byp_data = byp_data | rsp_beats[cand_meta_q[k].offset[OffW-1:BeatLog]];
        byp_r = byp_r | r_k;
      end
    end
    if (lb_fire) begin
      byp_data = byp_data | lb_data_q;
      byp_r = byp_r | lb_r;
    end
  end
  assign byp_oh = byp_fire ? rsp_oh : '0;

  // Late bypass. Capture: the response finds the path idle (registers) and does not bypass; its
  // first and second beats are selected by its slot's attributes (a select by the tag into
  // registers only). Next cycle the path is still idle (nothing was sent in the capture cycle;
  // the slot itself is eligible now): when the slot has no older unpicked slot of its ID, its
  // first beat goes through the output FIFO's fall-through to R, its second beat into the
  // in-flight register, and the generator continues from the third beat, as for the bypass.
  // Every field comes from registers (the slot's attributes and bank response by lb_slot_q).
  assign lb_cap = rsp_valid_i && byp_idle && ((cand_hit & cand_ready) == '0);
  assign rsp_meta = meta_q[rsp_slot_i];
  assign rsp_addr1 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(rsp_meta.offset), rsp_meta.size, axl_fe_pkg::PageW'(rsp_meta.wrap_mask)
  ) [OffW-1:0];
  assign lb_data1 = rsp_beats[rsp_addr1[OffW-1:BeatLog]];

  assign lb_meta = meta_q[lb_slot_q];
  assign lb_fire = lb_q && head[lb_slot_q] && !gen_active_q && !sel_valid_q && !infl_q &&
      (out_count == '0);
  always_comb begin : p_lb_oh
    lb_oh = '0;
    if (lb_fire) lb_oh[lb_slot_q] = 1'b1;
  end
  assign lb_resp = beat_resp(resp_q[lb_slot_q], lb_meta.excl && exokay_q[lb_slot_q]);
  assign lb_more = (lb_meta.beats != OneBeat);
  assign lb_gen = lb_more && (lb_meta.beats != OneBeat + OneBeat);
  assign lb_addr1 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(lb_meta.offset), lb_meta.size, axl_fe_pkg::PageW'(lb_meta.wrap_mask)
  ) [OffW-1:0];
  assign lb_addr2 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(lb_addr1), lb_meta.size, axl_fe_pkg::PageW'(lb_meta.wrap_mask)
  ) [OffW-1:0];
  assign lb_r = '{
          id: lb_meta.id,
          resp:
          poison_resp
          (
              lb_resp, beat_poisoned(poison_q[lb_slot_q], lb_meta.offset, lb_meta.size)
          ),
          last: lb_meta.last && !lb_more
      };

  // ---------------------------------------------------------------------------------------------
  // Beat generator
  // ---------------------------------------------------------------------------------------------
  // The output FIFO accepts a read issued now if its entries, the read in flight and the pop of
  // this cycle leave room.
  assign out_pop = r_valid_o && r_ready_i;
  assign out_credit = (32'(out_count) + 32'(infl_q)) < (OutDepth + 32'(out_pop));
  assign gen_issue = gen_active_q && out_credit;
  assign gen_final = gen_issue && (gen_left_q == OneBeat);
  assign gen_take_sel = sel_valid_q && (!gen_active_q || gen_final);
  assign gen_beat = gen_addr_q[OffW-1:BeatLog];

  always_comb begin : p_gen
    gen_active_d = gen_active_q;
    gen_slot_d   = gen_slot_q;
    gen_addr_d   = gen_addr_q;
    gen_left_d   = gen_left_q;
    gen_size_d   = gen_size_q;
    gen_wmask_d  = gen_wmask_q;
    gen_id_d     = gen_id_q;
    gen_resp_d   = gen_resp_q;
    gen_poison_d = gen_poison_q;
    gen_last_d   = gen_last_q;
    gen_nodata_d = gen_nodata_q;
    gen_rd_d     = gen_rd_q;
    gen_ctx_d    = gen_ctx_q;
    if (byp_fire) begin
      // Continue the bypassed slot from its third beat.
      gen_active_d = byp_gen;
      gen_slot_d   = rsp_slot_i;
      gen_addr_d   = byp_addr2;
      gen_left_d   = byp_meta.beats - (OneBeat + OneBeat);
      gen_size_d   = byp_meta.size;
      gen_wmask_d  = byp_meta.wrap_mask;
      gen_id_d     = byp_meta.id;
      gen_resp_d   = byp_resp;
      gen_poison_d = rsp_poison_i;
      gen_last_d   = byp_meta.last;
      gen_nodata_d = 1'b0;
      gen_rd_d     = byp_meta.rd;
      gen_ctx_d    = byp_meta.ctx;
    end else if (lb_fire) begin
      // Continue the late-bypassed slot from its third beat.
      gen_active_d = lb_gen;
      gen_slot_d   = lb_slot_q;
      gen_addr_d   = lb_addr2;
      gen_left_d   = lb_meta.beats - (OneBeat + OneBeat);
      gen_size_d   = lb_meta.size;
      gen_wmask_d  = lb_meta.wrap_mask;
      gen_id_d     = lb_meta.id;
      gen_resp_d   = lb_resp;
      gen_poison_d = poison_q[lb_slot_q];
      gen_last_d   = lb_meta.last;
      gen_nodata_d = 1'b0;
      gen_rd_d     = lb_meta.rd;
      gen_ctx_d    = lb_meta.ctx;
    end else if (gen_take_sel) begin
      gen_active_d = 1'b1;
      gen_slot_d   = sel_slot_q;
      gen_addr_d   = sel_meta_q.offset;
      gen_left_d   = sel_meta_q.beats;
      gen_size_d   = sel_meta_q.size;
      gen_wmask_d  = sel_meta_q.wrap_mask;
      gen_id_d     = sel_meta_q.id;
      gen_resp_d   = sel_resp_q;
      gen_poison_d = sel_poison_q;
      gen_last_d   = sel_meta_q.last;
      gen_nodata_d = sel_meta_q.no_data;
      gen_rd_d     = sel_meta_q.rd;
      gen_ctx_d    = sel_meta_q.ctx;
    end else if (gen_issue) begin
      gen_active_d = !gen_final;
      gen_addr_d = axl_fe_pkg::next_beat(axl_fe_pkg::PageW'(gen_addr_q), gen_size_q,
                                         axl_fe_pkg::PageW'(gen_wmask_q)) [OffW-1:0];
      gen_left_d = gen_left_q - OneBeat;
    end
  end

  // A slot is released when its last beat is read (or bypassed), so it can be reallocated in
  // the next cycle; its line is never needed again.
  always_comb begin : p_release
    rel_oh = '0;
    if (gen_final) rel_oh[gen_slot_q] = 1'b1;
    if (byp_fire && !byp_gen) rel_oh[rsp_slot_i] = 1'b1;
    if (lb_fire && !lb_gen) rel_oh[lb_slot_q] = 1'b1;
  end

  // Release of a read burst's slot toward the splitter, registered.
  logic rel_valid_d, rel_valid_q;
  logic rel_ctx_d, rel_ctx_q;
  logic rel_last_d, rel_last_q;

  always_comb begin : p_rel_rd
    rel_valid_d = 1'b0;
    rel_ctx_d   = rel_ctx_q;
    rel_last_d  = rel_last_q;
    if (gen_final) begin
      rel_valid_d = gen_rd_q;
      rel_ctx_d   = gen_ctx_q;
      rel_last_d  = gen_last_q;
    end else if (byp_fire && !byp_gen) begin
      rel_valid_d = byp_meta.rd;
      rel_ctx_d   = byp_meta.ctx;
      rel_last_d  = byp_meta.last;
    end else if (lb_fire && !lb_gen) begin
      rel_valid_d = lb_meta.rd;
      rel_ctx_d   = lb_meta.ctx;
      rel_last_d  = lb_meta.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rel_rd_q
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_ctx_q   <= 1'b0;
      rel_last_q  <= 1'b0;
    end else begin
      rel_valid_q <= rel_valid_d;
      rel_ctx_q   <= rel_ctx_d;
      rel_last_q  <= rel_last_d;
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_ctx_o   = rel_ctx_q;
  assign rel_last_o  = rel_last_q;

  // Read in flight toward the output FIFO
  // A beat that overlaps a poisoned word answers SLVERR (the bypass's second beat, or the
  // generator's beat).
  logic gen_poisoned;
  logic byp1_poisoned;
  logic lb1_poisoned;
  assign gen_poisoned  = beat_poisoned(gen_poison_q, gen_addr_q, gen_size_q);
  assign byp1_poisoned = beat_poisoned(rsp_poison_i, byp_addr1, byp_meta.size);
  assign lb1_poisoned  = beat_poisoned(poison_q[lb_slot_q], lb_addr1, lb_meta.size);

  always_comb begin : p_infl
    infl_d        = gen_issue || (byp_fire && byp_more) || (lb_fire && lb_more);
    infl_byp_d    = byp_fire || lb_fire;
    infl_beat_d   = gen_beat;
    infl_nodata_d = gen_nodata_q;
    infl_meta_d   = '{id: gen_id_q, resp: gen_resp_q, last: gen_last_q && (gen_left_q == OneBeat)};
    if (byp_fire) begin
      infl_nodata_d = 1'b0;
      infl_meta_d   = '{id: byp_meta.id, resp: byp_resp, last: byp_meta.last && !byp_gen};
    end else if (lb_fire) begin
      infl_nodata_d = 1'b0;
      infl_meta_d   = '{id: lb_meta.id, resp: lb_resp, last: lb_meta.last && !lb_gen};
    end
    if (byp_fire ? byp1_poisoned : (lb_fire ? lb1_poisoned : gen_poisoned)) begin
      infl_meta_d.resp = axl_pkg::AXL_RESP_SLVERR;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line storage: RamParts RAMs, array p holding bits [p*RamW +: RamW] of every slot's line,
  // all written with the whole line, one of them read per beat
  // ---------------------------------------------------------------------------------------------
  // A slot is written once, by its response, and read only after it has arrived, so a read
  // never meets the write of its own slot in one cycle. The beat index's high bits name the
  // array; only that array is read, and infl_beat_q (the same index, registered) selects the
  // beat from the arrays' outputs in the next cycle, where the other array still holds an older
  // read.
  for (genvar p = 0; p < RamParts; p++) begin : gen_ram
    logic ram_re;
    assign ram_re = gen_issue && !gen_nodata_q &&
        (gen_beat[BeatIdxW-1-:RamIdxW] == RamIdxW'(unsigned'(p)));
    axl_ram_2p #(
        .Width(RamW),
        .Depth(N)
    ) u_ram (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .we_i       (rsp_valid_i),
        .waddr_i    (rsp_slot_i),
        .wdata_i    (rsp_rdata_i[p*RamW+:RamW]),
        .re_i       (ram_re),
        .raddr_i    (gen_slot_q),
        .rdata_o    (ram_rdata[p])
    );
  end

  assign ram_beats = line_beats_t'(ram_rdata);

  // ---------------------------------------------------------------------------------------------
  // R output FIFO
  // ---------------------------------------------------------------------------------------------
  assign out_push  = infl_q || byp_fire || lb_fire;

  // A bypass (or late bypass) needs an empty in-flight register, so the registered infl_q
  // selects the source:
  // when neither pushes, the FIFO ignores its input.
  always_comb begin : p_push
    if (!infl_q) begin
      push_data = byp_data;
      push_meta = byp_r;
    end else begin
      push_data = infl_byp_q ? infl_data_q : (infl_nodata_q ? '0 : ram_beats[infl_beat_q]);
      push_meta = infl_meta_q;
    end
  end

  assign out_in = {push_meta, push_data};

  axl_fifo #(
      .Width      (OutW),
      .Depth      (OutDepth),
      .FallThrough(1'b1)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(r_valid_o),
      .out_ready_i(r_ready_i),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  assign {r_o, r_data_o} = out_data;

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
      dep_q        <= '0;
      nd_q         <= '0;
      free_valid_q <= 1'b0;
      free_slot_q  <= '0;
      amo_wait_q   <= 1'b0;
      rd_hold_q    <= 1'b0;
      sel_valid_q  <= 1'b0;
      cand_valid_q <= '0;
      for (int unsigned k = 0; k < NumCand; k++) begin
        cand_slot_q[k] <= '0;
      end
      gen_active_q <= 1'b0;
      gen_left_q   <= '0;
      infl_q       <= 1'b0;
      ack_valid_q  <= 1'b0;
      lb_q         <= 1'b0;
    end else begin
      valid_q      <= valid_d;
      arrived_q    <= arrived_d;
      picked_q     <= picked_d;
      dep_q        <= dep_d;
      nd_q         <= nd_d;
      free_valid_q <= free_valid_d;
      free_slot_q  <= free_slot_d;
      amo_wait_q   <= amo_wait_d;
      rd_hold_q    <= rd_hold_d;
      sel_valid_q  <= sel_valid_d;
      cand_valid_q <= cand_valid_d;
      for (int unsigned k = 0; k < NumCand; k++) begin
        cand_slot_q[k] <= cand_slot_d[k];
      end
      gen_active_q <= gen_active_d;
      gen_left_q   <= gen_left_d;
      infl_q       <= infl_d;
      ack_valid_q  <= ack_valid_d;
      lb_q         <= lb_cap;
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
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (alloc_oh[s]),
        .d_i        (alloc_meta),
        .q_o        (meta_raw[s])
    );

    axl_cg_reg #(
        .Width(RspRecW)
    ) u_rsp (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (rsp_oh[s]),
        .d_i        ({rsp_resp_i, rsp_exokay_i, rsp_poison_i}),
        .q_o        (rsp_rec_q)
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

  // Select register payload, one clock-gated group.
  logic [SelRecW-1:0] sel_rec_q;

  axl_cg_reg #(
      .Width(SelRecW)
  ) u_sel_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (sel_load),
      .d_i        ({sel_slot_d, sel_meta_d, sel_resp_d, sel_poison_d}),
      .q_o        (sel_rec_q)
  );

  assign sel_slot_q   = sel_rec_q[SelRecW-1-:SlotW];
  assign sel_meta_q   = rob_meta_t'(sel_rec_q[SelRecW-SlotW-1-:$bits(rob_meta_t)]);
  assign sel_resp_q   = axl_pkg::axl_resp_e'(sel_rec_q[axl_pkg::WordsPerLine+:2]);
  assign sel_poison_q = sel_rec_q[axl_pkg::WordsPerLine-1:0];

  // Generator payload, one clock-gated group: {slot, addr, size, wmask, id, resp, poison, last,
  // nodata, rd, ctx}.
  logic [GenRecW-1:0] gen_rec_q;

  axl_cg_reg #(
      .Width(GenRecW)
  ) u_gen_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(byp_fire || lb_fire || gen_take_sel || gen_issue),
      .d_i({
        gen_slot_d,
        gen_addr_d,
        gen_size_d,
        gen_wmask_d,
        gen_id_d,
        gen_resp_d,
        gen_poison_d,
        gen_last_d,
        gen_nodata_d,
        gen_rd_d,
        gen_ctx_d
      }),
      .q_o(gen_rec_q)
  );

  assign gen_slot_q = gen_rec_q[GenRecW-1-:SlotW];
  assign gen_addr_q = gen_rec_q[GenRecW-SlotW-1-:OffW];
  assign gen_size_q = gen_rec_q[GenRecW-SlotW-OffW-1-:3];
  assign gen_wmask_q = gen_rec_q[GenRecW-SlotW-OffW-4-:OffW];
  assign gen_id_q = gen_rec_q[GenPoisonLsb+axl_pkg::WordsPerLine+2+:axl_pkg::IdW];
  assign gen_resp_q = axl_pkg::axl_resp_e'(gen_rec_q[GenPoisonLsb+axl_pkg::WordsPerLine+:2]);
  assign gen_poison_q = gen_rec_q[GenPoisonLsb+:axl_pkg::WordsPerLine];
  assign gen_last_q = gen_rec_q[3];
  assign gen_nodata_q = gen_rec_q[2];
  assign gen_rd_q = gen_rec_q[1];
  assign gen_ctx_q = gen_rec_q[0];

  always_ff @(posedge clk_i) begin : p_infl_data
    if (infl_d) begin
      infl_beat_q   <= infl_beat_d;
      infl_meta_q   <= infl_meta_d;
      infl_nodata_q <= infl_nodata_d;
      infl_byp_q    <= infl_byp_d;
    end
  end

  // The bypassed slot's second beat, one clock-gated group; loaded with every response that
  // finds the path idle (the late bypass's second beat when it hits no candidate). Nothing
  // reads it before the next bypass or late bypass: infl_q is low in such a cycle and in the
  // next one unless that is the bypass's push.
  logic byp_cap;
  assign byp_cap = rsp_valid_i && byp_idle;

  axl_cg_reg #(
      .Width(DataW)
  ) u_infl_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (byp_cap),
      .d_i        ((cand_hit != '0) ? byp_data1 : lb_data1),
      .q_o        (infl_data_q)
  );

  // The late bypass's slot and first beat.
  always_ff @(posedge clk_i) begin : p_lb_slot
    if (byp_cap) lb_slot_q <= rsp_slot_i;
  end

  axl_cg_reg #(
      .Width(DataW)
  ) u_lb_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (byp_cap),
      .d_i        (rsp_beats[rsp_meta.offset[OffW-1:BeatLog]]),
      .q_o        (lb_data_q)
  );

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
  `AXL_ELAB_CHECK(gen_chk_width, (DataW == 64) || (DataW == 128), "PortDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_tag, SlotW < axl_pkg::ReqTagW, "reorder slot does not fit the tag")
  `AXL_ELAB_CHECK(gen_chk_ram_parts, RamPartsOk, "RamParts: a power of two, 2 to BeatsPerLine")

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
  `AXL_ASSERT_NEVER(a_pick_byp, (pick_oh != '0) && byp_fire)
  `AXL_ASSERT_NEVER(a_pick_lb, (pick_oh != '0) && lb_fire)
  `AXL_ASSERT_NEVER(a_byp_lb, byp_fire && lb_fire)
  // The path found idle at the capture is still idle in the next cycle.
  `AXL_ASSERT(a_lb_idle, lb_q |-> !gen_active_q && !sel_valid_q && !infl_q && (out_count == '0))
  `AXL_ASSERT(a_lb_arrived,
              lb_q |-> valid_q[lb_slot_q] && arrived_q[lb_slot_q] && !picked_q[lb_slot_q])
  `AXL_ASSERT_NEVER(a_pick_dep, (pick_oh & ~head) != '0)
  `AXL_ASSERT_NEVER(a_rel_unpicked, (rel_oh & ~(picked_q | byp_oh | lb_oh)) != '0)
  `AXL_ASSERT_NEVER(a_picked_invalid, (picked_q & ~valid_q) != '0)
  // The output FIFO never overflows: the credit rule covers the read in flight.
  `AXL_ASSERT_NEVER(a_out_overflow, out_push && !out_in_ready)
  `AXL_ASSERT_NEVER(a_out_collide, (byp_fire || lb_fire) && infl_q)
  // A slot is held by at most one candidate register, and a response matches at most one.
  `AXL_ASSERT_ONEHOT0(a_cand_hit, cand_hit)
  `AXL_ASSERT(a_gen_left, gen_active_q |-> gen_left_q != '0)
  `AXL_ASSERT_HANDSHAKE(a_r_hs, r_valid_o, r_ready_i, {r_o, r_data_o})
  `AXL_ASSERT_KNOWN(a_r_known, {r_valid_o, amo_ack_valid_o, rd_alloc_avail_o, amo_alloc_gnt_o})

`ifndef AXL_ASSERT_OFF
  // In-order check per ID, independent of the ordering matrix: every allocation gets a sequence
  // number; when a slot is released, no reserved slot of the same ID may be older (the signed
  // 32-bit difference tells the age).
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

  assign chk_rel_slot = gen_final ? gen_slot_q : (lb_fire ? lb_slot_q : rsp_slot_i);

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
