// Bypass of the read reorder buffer: a line response whose slot may send at once (no older
// unpicked slot of its ID, output path idle) passes its first beat to the R output FIFO in its
// own cycle (bypass, for a candidate's slot) or in the next cycle from registers (late bypass),
// and its second beat through the in-flight register; the generator continues from the third.
//
// Candidates: cfg_rob_cand registers each hold a reserved head slot that waits for its
// response, with a copy of its attributes, loaded from registered state only, so the response's
// way to R selects nothing by its tag through the slots. A response that finds the path idle
// and hits no candidate is captured for the late bypass.
// Latency: the bypass is combinational from the response (rsp_*) to first_*; the late bypass
// is one cycle later, from registers. Handshakes: none (responses are always accepted; load_o
// takes the output path, which the slot control and the R generation report idle).
`include "axl_assert.svh"

module axl_fe_rob_byp #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned DataW = Cfg.PortDataW,
    localparam int unsigned SlotW = axl_fe_pkg::RobSlotW,
    localparam int unsigned N = axl_fe_pkg::RobSlots
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Line responses (the reorder buffer's inputs)
    input logic rsp_valid_i,  // response for a slot
    input logic [SlotW-1:0] rsp_slot_i,  // its slot
    input axl_pkg::axl_resp_e rsp_resp_i,  // bank response
    input logic rsp_exokay_i,  // exclusive read: the bank set the reservation
    input logic [axl_pkg::WordsPerLine-1:0] rsp_poison_i,  // poisoned 64-bit words
    input logic [axl_pkg::LineBits-1:0] rsp_rdata_i,  // the line
    input logic nd_arrive_valid_i,  // an atomic's slot ends without a request
    input logic [SlotW-1:0] nd_arrive_slot_i,  // that slot
    // Slot state of the slot control (registers)
    input logic [N-1:0] valid_i,  // slot reserved
    input logic [N-1:0] arrived_i,  // line or error present
    input logic [N-1:0] picked_i,  // slot committed to the output
    input logic [N-1:0] head_i,  // no older unpicked slot of its ID
    input axl_fe_pkg::rob_meta_t meta_i[N],  // attributes
    input axl_pkg::axl_resp_e resp_i[N],  // bank response at arrival
    input logic [N-1:0] exokay_i,  // reservation set, at arrival
    input logic [axl_pkg::WordsPerLine-1:0] poison_i[N],  // poisoned words, at arrival
    // Output path state (registers)
    input logic out_idle_i,  // select register, generator, read in flight and R FIFO empty
    input logic eligible_any_i,  // a slot is eligible for the pick
    // Output path taken: first beat to the R FIFO now, second beat to the in-flight register
    output logic load_o,  // bypass or late bypass sends a slot
    output logic lb_fire_o,  // ... the late bypass (it takes the path in place of a pick)
    output logic [N-1:0] pick_oh_o,  // the slot sent, one-hot (picked in this cycle)
    output logic [DataW-1:0] first_data_o,  // first beat (zero without load_o)
    output axl_pkg::axl_r_meta_t first_r_o,  // its R fields (zero without load_o)
    output logic second_valid_o,  // the slot has a second beat
    output axl_pkg::axl_r_meta_t second_r_o,  // its R fields
    output logic [DataW-1:0] second_data_q_o,  // the second beat, registered: read next cycle
    output logic cont_valid_o,  // the slot has a third beat: the generator continues
    output axl_fe_pkg::rob_gen_t cont_o  // generator load from the third beat
);

  import axl_fe_pkg::rob_meta_t;
  import axl_fe_pkg::beat_resp;
  import axl_fe_pkg::beat_poisoned;
  import axl_fe_pkg::poison_resp;

  localparam int unsigned OffW = axl_pkg::OffW;
  localparam int unsigned CntW = axl_fe_pkg::BeatCntW;
  localparam int unsigned BeatLog = $clog2(DataW / 8);
  localparam int unsigned BeatsPerLine = axl_pkg::LineBits / DataW;
  localparam logic [CntW-1:0] OneBeat = CntW'(1'b1);
  localparam logic [CntW-1:0] TwoBeats = CntW'(2'd2);
  localparam int unsigned NumCand = axl_pkg::cfg_rob_cand(Cfg);
  localparam int unsigned CandW = $clog2(NumCand);

  logic [BeatsPerLine-1:0][DataW-1:0] rsp_beats;  // the response line by beat position
  logic byp_idle;  // output path idle and nothing eligible

  // Candidates
  logic [NumCand-1:0] cand_valid_d, cand_valid_q;  // the slot is reserved, its response due
  logic [SlotW-1:0] cand_slot_d[NumCand];
  logic [SlotW-1:0] cand_slot_q[NumCand];
  rob_meta_t cand_meta_q[NumCand];
  logic [N-1:0] cand_slots;  // slots held by a candidate register
  logic [NumCand-1:0] cand_hit;  // this cycle's response is the candidate's
  logic [NumCand-1:0] cand_clear;  // its response arrives, or its slot will get none
  logic [NumCand-1:0] cand_free;  // the register may take a new candidate
  logic [NumCand-1:0] cand_ld_wait;  // it takes the waiting slot wait_idx
  logic [CandW-1:0] free_k;  // first free register
  logic free_k_any;
  logic [N-1:0] wait_vec;  // reserved head slots that wait for a response, no candidate
  logic [SlotW-1:0] wait_idx;
  logic wait_any;

  // Bypass of this cycle's response. A response never answers a data-less slot (asserted in
  // the slot control): the bypass ignores no_data and err_resp.
  /* verilator lint_off UNUSEDSIGNAL */
  rob_meta_t byp_meta;
  rob_meta_t rsp_meta;  // attributes of this cycle's response's slot
  rob_meta_t lb_meta;
  logic [OffW-1:0] rsp_addr1;  // offset of the second beat of this cycle's response
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumCand-1:0] byp_sel;  // cand_hit, masked in a cycle of the late bypass
  logic byp_fire;
  logic byp_more;  // the bypassed slot has a second beat
  logic byp_gen;  // ... and a third, left to the generator
  logic [OffW-1:0] byp_addr1;  // offset of the second beat
  logic [OffW-1:0] byp_addr2;  // offset of the third beat
  logic [DataW-1:0] byp_data1;
  axl_pkg::axl_resp_e byp_resp;
  logic [DataW-1:0] byp_data;
  axl_pkg::axl_r_meta_t byp_r;  // R fields of the first beat

  // Late bypass
  logic lb_cap;  // this cycle's response is captured for the late bypass
  logic lb_q;  // a response was captured in the previous cycle
  logic [SlotW-1:0] lb_slot_q;  // its slot
  logic [DataW-1:0] lb_data_q;  // its first beat
  logic [DataW-1:0] lb_data1;  // second beat of this cycle's response
  logic lb_fire;  // the captured response goes to R now
  axl_pkg::axl_resp_e lb_resp;
  logic lb_more;  // the slot has a second beat (captured)
  logic lb_gen;  // ... and a third, left to the generator
  logic [OffW-1:0] lb_addr1;
  logic [OffW-1:0] lb_addr2;
  axl_pkg::axl_r_meta_t lb_r;  // R fields of its first beat
  logic byp_cap;  // a response finds the path idle: its beats are captured

  for (genvar b = 0; b < BeatsPerLine; b++) begin : gen_rsp_beats
    assign rsp_beats[b] = rsp_rdata_i[b*DataW+:DataW];
  end

  assign byp_idle = out_idle_i && !eligible_any_i;

  // ---------------------------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------------------------
  // A register is free when empty, or when its slot's response arrives, its atomic ends without
  // a request, or its slot is seen arrived (a response in the cycle it was chosen). Per cycle the
  // first free register takes the lowest reserved head slot that waits for its response and is
  // no candidate (registered state; its attributes by a select of the slot registers). A slot is
  // loaded at the earliest in the cycle after its allocation, from registers only: no path from
  // the AR inputs through the splitter's decision reaches a candidate register.
  always_comb begin : p_cand_state
    cand_slots = '0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      cand_hit[k] = rsp_valid_i && cand_valid_q[k] && (rsp_slot_i == cand_slot_q[k]);
      cand_clear[k] = cand_valid_q[k] && (cand_hit[k] || arrived_i[cand_slot_q[k]] ||
                                          (nd_arrive_valid_i && (nd_arrive_slot_i ==
                                                                 cand_slot_q[k])));
      cand_free[k] = !cand_valid_q[k] || cand_clear[k];
      if (cand_valid_q[k]) cand_slots[cand_slot_q[k]] = 1'b1;
    end
  end

  always_comb begin : p_wait_vec
    for (int unsigned s = 0; s < N; s++) begin
      wait_vec[s] = valid_i[s] && !arrived_i[s] && head_i[s] && !meta_i[s].no_data &&
          !cand_slots[s];
    end
  end

  axl_prio_enc #(
      .N(N)
  ) u_wait_enc (
      .in_i   (wait_vec),
      .idx_o  (wait_idx),
      .valid_o(wait_any)
  );

  // The waiting slot takes the first free register. A candidate never needs to be evicted: it
  // is loaded only while its slot is a head slot, and a head slot stays one until it is picked
  // (a predecessor pointer is only ever cleared), which is after its response clears it.
  axl_prio_enc #(
      .N(NumCand)
  ) u_cand_free_enc (
      .in_i   (cand_free),
      .idx_o  (free_k),
      .valid_o(free_k_any)
  );

  always_comb begin : p_cand
    for (int unsigned k = 0; k < NumCand; k++) begin
      cand_ld_wait[k] = wait_any && free_k_any && (free_k == CandW'(k));
      cand_valid_d[k] = (cand_valid_q[k] && !cand_clear[k]) || cand_ld_wait[k];
      cand_slot_d[k]  = cand_ld_wait[k] ? wait_idx : cand_slot_q[k];
    end
  end

  for (genvar k = 0; k < NumCand; k++) begin : gen_cand
    axl_cg_reg #(
        .Width($bits(rob_meta_t))
    ) u_cand_meta (
        .clk_i(clk_i),
        .test_mode_i(test_mode_i),
        .en_i(cand_ld_wait[k]),
        .d_i(meta_i[wait_idx]),
        .q_o(cand_meta_q[k])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------------------------
  // Only a candidate's response bypasses, only on an idle output path with nothing eligible. Its
  // first beat goes straight into the R output FIFO and its second beat into the in-flight
  // register (pushed in the next cycle), so the generator's first RAM read, one cycle after the
  // line is written, follows without a gap. Every condition but the tag compares comes from
  // registers, and the response's attributes are an AND-OR of the candidates' registers by the
  // compares. In a late bypass cycle, a response that hits a candidate does not bypass (the slot
  // being sent is eligible, so the path is not idle); byp_sel keeps it off the shared first beat.
  assign byp_sel = cand_hit & {NumCand{!lb_fire}};

  always_comb begin : p_byp_meta
    byp_meta = '0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      if (byp_sel[k]) byp_meta = byp_meta | cand_meta_q[k];
    end
  end

  assign byp_fire = (cand_hit != '0) && byp_idle;
  assign byp_more = (byp_meta.beats != OneBeat);
  assign byp_gen = byp_more && (byp_meta.beats != TwoBeats);
  assign byp_addr1 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(byp_meta.offset), byp_meta.size, axl_fe_pkg::PageW'(byp_meta.wrap_mask)
  ) [OffW-1:0];
  assign byp_addr2 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(byp_addr1), byp_meta.size, axl_fe_pkg::PageW'(byp_meta.wrap_mask)
  ) [OffW-1:0];
  assign byp_data1 = rsp_beats[byp_addr1[OffW-1:BeatLog]];
  assign byp_resp = beat_resp(rsp_resp_i, byp_meta.excl && rsp_exokay_i);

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

  // ---------------------------------------------------------------------------------------------
  // Late bypass
  // ---------------------------------------------------------------------------------------------
  // Capture: the response finds the path idle (registers) and does not bypass; its first and
  // second beats are selected by its slot's attributes (a select by the tag into registers
  // only). Next cycle the path is still idle (nothing was sent in the capture cycle; the slot
  // itself is eligible now): when the slot has no older unpicked slot of its ID, its first beat
  // goes through the output FIFO's fall-through to R, its second beat into the in-flight
  // register, and the generator continues from the third beat, as for the bypass. Every field
  // comes from registers (the slot's attributes and bank response by lb_slot_q).
  assign lb_cap = rsp_valid_i && byp_idle && (cand_hit == '0);
  assign rsp_meta = meta_i[rsp_slot_i];
  assign rsp_addr1 = axl_fe_pkg::next_beat(
      axl_fe_pkg::PageW'(rsp_meta.offset), rsp_meta.size, axl_fe_pkg::PageW'(rsp_meta.wrap_mask)
  ) [OffW-1:0];
  assign lb_data1 = rsp_beats[rsp_addr1[OffW-1:BeatLog]];

  assign lb_meta = meta_i[lb_slot_q];
  assign lb_fire = lb_q && head_i[lb_slot_q] && out_idle_i;
  assign lb_resp = beat_resp(resp_i[lb_slot_q], lb_meta.excl && exokay_i[lb_slot_q]);
  assign lb_more = (lb_meta.beats != OneBeat);
  assign lb_gen = lb_more && (lb_meta.beats != TwoBeats);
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
              lb_resp, beat_poisoned(poison_i[lb_slot_q], lb_meta.offset, lb_meta.size)
          ),
          last: lb_meta.last && !lb_more
      };

  // ---------------------------------------------------------------------------------------------
  // Outputs: the slot sent, its second beat and the generator's continuation
  // ---------------------------------------------------------------------------------------------
  assign load_o = byp_fire || lb_fire;
  assign lb_fire_o = lb_fire;
  assign first_data_o = byp_data;
  assign first_r_o = byp_r;

  always_comb begin : p_pick_oh
    pick_oh_o = '0;
    if (byp_fire) pick_oh_o[rsp_slot_i] = 1'b1;
    if (lb_fire) pick_oh_o[lb_slot_q] = 1'b1;
  end

  // A beat that overlaps a poisoned word answers SLVERR (the second beat here).
  always_comb begin : p_second
    second_valid_o = lb_fire ? lb_more : byp_more;
    second_r_o = '{id: byp_meta.id, resp: byp_resp, last: byp_meta.last && !byp_gen};
    if (beat_poisoned(rsp_poison_i, byp_addr1, byp_meta.size)) begin
      second_r_o.resp = axl_pkg::AXL_RESP_SLVERR;
    end
    if (lb_fire) begin
      second_r_o = '{id: lb_meta.id, resp: lb_resp, last: lb_meta.last && !lb_gen};
      if (beat_poisoned(poison_i[lb_slot_q], lb_addr1, lb_meta.size)) begin
        second_r_o.resp = axl_pkg::AXL_RESP_SLVERR;
      end
    end
  end

  always_comb begin : p_cont
    cont_valid_o = byp_gen;
    cont_o = '{
        slot: rsp_slot_i,
        addr: byp_addr2,
        left: byp_meta.beats - TwoBeats,
        size: byp_meta.size,
        wmask: byp_meta.wrap_mask,
        id: byp_meta.id,
        resp: byp_resp,
        poison: rsp_poison_i,
        last: byp_meta.last,
        nodata: 1'b0,
        rd: byp_meta.rd,
        ctx: byp_meta.ctx
    };
    if (lb_fire) begin
      cont_valid_o = lb_gen;
      cont_o = '{
          slot: lb_slot_q,
          addr: lb_addr2,
          left: lb_meta.beats - TwoBeats,
          size: lb_meta.size,
          wmask: lb_meta.wrap_mask,
          id: lb_meta.id,
          resp: lb_resp,
          poison: poison_i[lb_slot_q],
          last: lb_meta.last,
          nodata: 1'b0,
          rd: lb_meta.rd,
          ctx: lb_meta.ctx
      };
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      cand_valid_q <= '0;
      for (int unsigned k = 0; k < NumCand; k++) begin
        cand_slot_q[k] <= '0;
      end
      lb_q <= 1'b0;
    end else begin
      cand_valid_q <= cand_valid_d;
      for (int unsigned k = 0; k < NumCand; k++) begin
        cand_slot_q[k] <= cand_slot_d[k];
      end
      lb_q <= lb_cap;
    end
  end

  // The second beat, one clock-gated group; loaded with every response that finds the path
  // idle (the late bypass's second beat when it hits no candidate). Nothing reads it before the
  // next bypass or late bypass: the in-flight register is empty in such a cycle and in the next
  // one unless that is the bypass's push.
  assign byp_cap = rsp_valid_i && byp_idle;

  axl_cg_reg #(
      .Width(DataW)
  ) u_second_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(byp_cap),
      .d_i((cand_hit != '0) ? byp_data1 : lb_data1),
      .q_o(second_data_q_o)
  );

  // The late bypass's slot and first beat.
  always_ff @(posedge clk_i) begin : p_lb_slot
    if (byp_cap) lb_slot_q <= rsp_slot_i;
  end

  axl_cg_reg #(
      .Width(DataW)
  ) u_lb_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(byp_cap),
      .d_i(rsp_beats[rsp_meta.offset[OffW-1:BeatLog]]),
      .q_o(lb_data_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cand, NumCand >= 2, "cfg_rob_cand must give two or more candidates")

  `AXL_ASSERT_NEVER(a_byp_lb, byp_fire && lb_fire)
  // The path found idle at the capture is still idle in the next cycle.
  `AXL_ASSERT(a_lb_idle, lb_q |-> out_idle_i)
  `AXL_ASSERT(a_lb_arrived,
              lb_q |-> valid_i[lb_slot_q] && arrived_i[lb_slot_q] && !picked_i[lb_slot_q])
  // A slot is held by at most one candidate register, and a response matches at most one.
  `AXL_ASSERT_ONEHOT0(a_cand_hit, cand_hit)
  `AXL_ASSERT_ONEHOT0(a_cand_load, cand_ld_wait)
  // A candidate's slot is reserved, unpicked and a head slot (so a hit may bypass at once).
  for (genvar k = 0; k < NumCand; k++) begin : gen_chk_cand_head
    `AXL_ASSERT(a_cand_head,
                cand_valid_q[k] |-> valid_i[cand_slot_q[k]] && !picked_i[cand_slot_q[k]] &&
                head_i[cand_slot_q[k]])
  end
  `AXL_ASSERT_KNOWN(a_known_load, load_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
