// Memory-side manager, refill data path: AXI read data beats forwarded to the served banks.
//
// AXI4 lets read data of different IDs interleave beat by beat, so every read ID (local bank,
// MSHR) has a slot: a beat position (initialized to the critical beat when the refill is
// accepted, advancing with wrap-around) and a combined response. The slot of an incoming beat is
// read by its RID in the R handshake cycle and updated at that edge; the beat, its line position,
// its RUSER poison flags and the response merged so far are loaded into the fill beat register,
// which drives fill_beat_o of every served bank, with fill_beat_valid_o set for the bank named by
// RID. The manager stores no line: the bank writes each beat into the MSHR's line buffer.
// r_ready_o is high whenever out of reset; the banks take every beat (no ready).
// Latency: one cycle from the R handshake to fill_beat_valid_o. Throughput: one beat per cycle.
`include "axl_assert.svh"

module axl_mem_fill #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumLocal = axl_mem_pkg::mem_local_banks(
        Cfg.NumBanks, Cfg.NumMemPorts
    ),  // served banks
    localparam int unsigned LbW = axl_pkg::idx_w(NumLocal),  // local bank index width
    localparam int unsigned MshrW = axl_pkg::idx_w(Cfg.NumMshr),  // MSHR index width
    localparam int unsigned BeatW = axl_pkg::idx_w(axl_pkg::cfg_mem_beats(Cfg))  // beat index
) (
    input  logic                                          clk_i,              // clock
    input  logic                                          rst_ni,             // reset, low
    input  logic                                          test_mode_i,        // scan test mode
    // Slot of an accepted refill (axl_mem_ar)
    input  logic                                          init_valid_i,       // refill accepted
    input  logic                    [            LbW-1:0] init_bank_i,        // local bank
    input  logic                    [          MshrW-1:0] init_mshr_i,        // MSHR index
    input  logic                    [          BeatW-1:0] init_beat_i,        // critical beat
    // AXI read data channel
    input  logic                                          r_valid_i,          // R valid
    output logic                                          r_ready_o,          // R ready
    input  logic                    [   Cfg.MemDataW-1:0] r_data_i,           // R data
    input  axl_pkg::axl_r_meta_t                          r_i,                // ID, resp, last
    input  logic                    [Cfg.MemDataW/64-1:0] r_poison_i,         // RUSER poison
    // Fill beats to the served banks (no ready)
    output logic                    [       NumLocal-1:0] fill_beat_valid_o,  // beat valid
    output axl_pkg::axl_fill_beat_t [       NumLocal-1:0] fill_beat_o         // the beat
);

  import axl_pkg::*;

  localparam int unsigned Beats = cfg_mem_beats(Cfg);  // manager beats per line
  localparam int unsigned PoisonW = Cfg.MemDataW / 64;  // poison flags per beat
  localparam logic [BeatW-1:0] BeatOne = 1;

  // ---------------------------------------------------------------------------------------------
  // R handshake and slot lookup by RID
  // ---------------------------------------------------------------------------------------------
  logic             r_ready_q;  // low in reset only
  logic             r_take;
  logic [  LbW-1:0] in_bank;  // local bank of the incoming beat, from RID
  logic [MshrW-1:0] in_mshr;  // MSHR of the incoming beat, from RID

  assign r_take    = r_valid_i && r_ready_q;
  assign r_ready_o = r_ready_q;
  assign in_bank   = r_i.id[axl_mem_pkg::IdBankLsb+:LbW];
  assign in_mshr   = r_i.id[MshrW-1:0];

  // A slot is initialized at the refill's acceptance, before its AR is issued, and its beats
  // arrive after the AR, so an initialization and a beat never meet in one slot in one cycle.
  logic      [NumLocal-1:0][Cfg.NumMshr-1:0][BeatW-1:0] slot_pos_q;
  axl_resp_e [NumLocal-1:0][Cfg.NumMshr-1:0]            slot_resp_q;
  logic      [NumLocal-1:0][Cfg.NumMshr-1:0]            slot_init;
  logic      [NumLocal-1:0][Cfg.NumMshr-1:0]            slot_beat;
  logic      [   BeatW-1:0]                             in_pos;  // line position of the beat
  axl_resp_e                                            in_resp;  // response of the burst so far

  for (genvar l = 0; l < NumLocal; l++) begin : gen_slot_bank
    for (genvar m = 0; m < Cfg.NumMshr; m++) begin : gen_slot
      assign slot_init[l][m] = init_valid_i && (init_bank_i == LbW'(unsigned'(l)))
          && (init_mshr_i == MshrW'(unsigned'(m)));
      assign slot_beat[l][m] = r_take && (in_bank == LbW'(unsigned'(l)))
          && (in_mshr == MshrW'(unsigned'(m)));

      logic      [BeatW-1:0] pos_d;
      axl_resp_e             resp_d;

      always_comb begin
        if (slot_init[l][m]) begin
          pos_d  = init_beat_i;
          resp_d = AXL_RESP_OKAY;
        end else begin
          pos_d  = slot_pos_q[l][m] + BeatOne;
          resp_d = axl_mem_pkg::resp_merge(slot_resp_q[l][m], r_i.resp);
        end
      end

      // Position and response of the slot, loaded at an initialization or a beat.
      axl_cg_reg #(
          .Width(BeatW + unsigned'($bits(axl_resp_e)))
      ) u_slot (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .en_i       (slot_init[l][m] || slot_beat[l][m]),
          .d_i        ({pos_d, resp_d}),
          .q_o        ({slot_pos_q[l][m], slot_resp_q[l][m]})
      );
    end
  end

  assign in_pos  = slot_pos_q[in_bank][in_mshr];
  assign in_resp = axl_mem_pkg::resp_merge(slot_resp_q[in_bank][in_mshr], r_i.resp);

  // ---------------------------------------------------------------------------------------------
  // Fill beat register (one payload for every served bank, one valid per bank)
  // ---------------------------------------------------------------------------------------------
  logic           [NumLocal-1:0] beat_valid_q;
  axl_fill_beat_t                beat_d;
  axl_fill_beat_t                beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_r_ctrl
    if (!rst_ni) begin
      r_ready_q    <= 1'b0;
      beat_valid_q <= '0;
    end else begin
      r_ready_q <= 1'b1;
      for (int unsigned l = 0; l < NumLocal; l++) begin
        beat_valid_q[l] <= r_take && (in_bank == LbW'(l));
      end
    end
  end

  always_comb begin : p_beat
    beat_d                        = '0;
    beat_d.mshr                   = r_i.id[MshrIdxW-1:0];
    beat_d.beat[BeatW-1:0]        = in_pos;
    beat_d.data[Cfg.MemDataW-1:0] = r_data_i;
    beat_d.poison[PoisonW-1:0]    = r_poison_i;
    beat_d.resp                   = in_resp;
    beat_d.last                   = r_i.last;
  end

  axl_cg_reg #(
      .Width($bits(axl_fill_beat_t))
  ) u_beat_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (r_take),
      .d_i        (beat_d),
      .q_o        (beat_q)
  );

  assign fill_beat_valid_o = beat_valid_q;
  for (genvar l = 0; l < NumLocal; l++) begin : gen_out
    assign fill_beat_o[l] = beat_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "Cfg is not a legal configuration")
  `AXL_ELAB_CHECK(gen_chk_beats, (Beats == 4) || (Beats == 8), "MemDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_beat_w, BeatW <= MemBeatW, "beat index exceeds its field")

`ifndef AXL_ASSERT_OFF
  // Outstanding reads and their beat counts, kept for the checks only.
  logic [NumLocal-1:0][Cfg.NumMshr-1:0]            chk_busy_q;
  logic [NumLocal-1:0][Cfg.NumMshr-1:0][BeatW-1:0] chk_beats_q;

  for (genvar l = 0; l < NumLocal; l++) begin : gen_chk_bank
    for (genvar m = 0; m < Cfg.NumMshr; m++) begin : gen_slot
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk
        if (!rst_ni) begin
          chk_busy_q[l][m]  <= 1'b0;
          chk_beats_q[l][m] <= '0;
        end else begin
          if (slot_init[l][m]) begin
            chk_busy_q[l][m]  <= 1'b1;
            chk_beats_q[l][m] <= '0;
          end else if (slot_beat[l][m]) begin
            chk_beats_q[l][m] <= chk_beats_q[l][m] + BeatOne;
            if (r_i.last) chk_busy_q[l][m] <= 1'b0;
          end
        end
      end
      // Read IDs are unique while outstanding: a slot is reused only after its last beat.
      `AXL_ASSERT_NEVER(a_id_unique, slot_init[l][m] && chk_busy_q[l][m])
      `AXL_ASSERT_NEVER(a_init_and_beat, slot_init[l][m] && slot_beat[l][m])
      `AXL_ASSERT_NEVER(a_beat_not_outstanding, slot_beat[l][m] && !chk_busy_q[l][m])
      // RLAST exactly on the last beat of the line.
      `AXL_ASSERT(a_rlast,
                  slot_beat[l][m] |-> (r_i.last == (chk_beats_q[l][m] == BeatW'(Beats - 1))))
    end
  end

  // Every RID is one this manager issued: {local bank index, MSHR index}.
  logic rid_legal;
  assign rid_legal = (32'(r_i.id[MemIdW-1:axl_mem_pkg::IdBankLsb]) < NumLocal)
      && (32'(r_i.id[axl_mem_pkg::IdBankLsb-1:0]) < Cfg.NumMshr);
  `AXL_ASSERT(a_rid_range, r_take |-> rid_legal)
  `AXL_ASSERT_NEVER(a_rresp_exokay, r_take && (r_i.resp == AXL_RESP_EXOKAY))
  `AXL_ASSERT_ONEHOT0(a_beat_onehot, beat_valid_q)
  `AXL_ASSERT_KNOWN(a_known_ctrl, {r_ready_o, fill_beat_valid_o})
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
