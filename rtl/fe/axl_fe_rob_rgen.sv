// R generation of the read reorder buffer: the line storage (two two-port RAMs, each holding
// half of every slot's line), the beat generator, the RAM read in flight and the two-entry R
// output FIFO that drives the R channel.
//
// The generator takes the select register's slot (sel_*) or the bypass's continuation (byp_*)
// and reads one beat per cycle from the line storage; the registered beat index selects the
// beat from the RAM outputs into the R output FIFO in the next cycle. A bypass pushes its first
// beat into the FIFO at once and its second beat through the in-flight register.
// Latency: generator load -> RAM read -> FIFO (falls through when empty) -> R: two cycles from
// the load to R valid; a bypass's first beat reaches R in the cycle of byp_load_i.
// Handshakes: sel_valid_i/sel_take_o (the generator takes the select register), R
// valid/ready; the line storage is written with every response (rsp_valid_i).
`include "axl_assert.svh"

module axl_fe_rob_rgen #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned DataW = Cfg.PortDataW,
    localparam int unsigned SlotW = axl_fe_pkg::RobSlotW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Line responses, written into the line storage
    input logic rsp_valid_i,  // response for a slot
    input logic [SlotW-1:0] rsp_slot_i,  // its slot
    input logic [axl_pkg::LineBits-1:0] rsp_rdata_i,  // the line
    // Select register of the slot control
    input logic sel_valid_i,  // the select register holds a picked slot
    input axl_fe_pkg::rob_gen_t sel_i,  // its generator load
    output logic sel_take_o,  // the generator takes it in this cycle
    // Bypass: first beat now, second beat through the in-flight register, then the generator
    input logic byp_load_i,  // the bypass sends a slot (only while out_idle_o)
    input logic [DataW-1:0] byp_first_data_i,  // first beat
    input axl_pkg::axl_r_meta_t byp_first_r_i,  // its R fields
    input logic byp_second_valid_i,  // the slot has a second beat
    input axl_pkg::axl_r_meta_t byp_second_r_i,  // its R fields
    input logic [DataW-1:0] byp_second_data_q_i,  // the second beat, registered at the bypass
    input logic byp_cont_valid_i,  // the slot has a third beat
    input axl_fe_pkg::rob_gen_t byp_cont_i,  // generator load from the third beat
    // State toward the slot control and the bypass
    output logic idle_o,  // no slot in the generator, no read in flight, R FIFO empty
    output logic rel_valid_o,  // the generator reads its slot's last beat: the slot is released
    output axl_fe_pkg::rob_gen_t gen_o,  // the generator's slot (slot, rd, ctx, last)
    // R channel
    output logic r_valid_o,  // R beat valid
    input logic r_ready_i,  // R beat taken
    output logic [DataW-1:0] r_data_o,  // RDATA
    output axl_pkg::axl_r_meta_t r_o  // RID, RRESP, RLAST
);

  import axl_fe_pkg::rob_gen_t;

  localparam int unsigned N = axl_fe_pkg::RobSlots;
  localparam int unsigned OffW = axl_pkg::OffW;
  localparam int unsigned CntW = axl_fe_pkg::BeatCntW;
  localparam int unsigned BeatLog = $clog2(DataW / 8);
  localparam int unsigned BeatsPerLine = axl_pkg::LineBits / DataW;
  localparam int unsigned BeatIdxW = $clog2(BeatsPerLine);
  localparam int unsigned OutDepth = 2;  // R output FIFO entries
  localparam int unsigned OutCntW = $clog2(OutDepth + 32'd1);  // count_o width
  localparam int unsigned OutW = DataW + unsigned'($bits(axl_pkg::axl_r_meta_t));
  localparam logic [CntW-1:0] OneBeat = CntW'(1'b1);
  // Line storage: RamParts arrays of RamW bits per slot, each over the 4,096 bits up to which
  // the RAM wrapper keeps an array in flops, so that both go onto two-port macros; a beat is
  // read from the one array that holds it. One array per beat position (32 x 128 bits on a
  // 128-bit port) would stay in flops.
  localparam int unsigned RamParts = 2;
  localparam int unsigned RamW = axl_pkg::LineBits / RamParts;
  localparam int unsigned RamIdxW = $clog2(RamParts);  // high bits of a beat index
  localparam bit RamPartsOk = (RamParts >= 2) && (RamParts <= BeatsPerLine) &&
      ((32'd1 << RamIdxW) == RamParts);

  // Beat generator
  logic gen_active_d, gen_active_q;
  rob_gen_t gen_d, gen_q;
  logic gen_en;  // the generator record loads or advances
  logic gen_issue;  // a beat is read this cycle
  logic gen_final;  // ... and it is the slot's last beat
  logic [BeatIdxW-1:0] gen_beat;

  // RAM read in flight (data in the next cycle)
  logic infl_d, infl_q;
  logic [BeatIdxW-1:0] infl_beat_q;
  axl_pkg::axl_r_meta_t infl_meta_d, infl_meta_q;
  logic infl_nodata_d, infl_nodata_q;
  logic infl_byp_q;  // the beat in flight is the bypassed slot's second beat
  logic [RamParts-1:0][RamW-1:0] ram_rdata;  // last read of each array
  typedef logic [BeatsPerLine-1:0][DataW-1:0] line_beats_t;
  line_beats_t ram_beats;  // the same bits, by beat position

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

  // ---------------------------------------------------------------------------------------------
  // Beat generator
  // ---------------------------------------------------------------------------------------------
  // The output FIFO accepts a read issued now if its entries, the read in flight and the pop of
  // this cycle leave room.
  assign out_pop = r_valid_o && r_ready_i;
  assign out_credit = (32'(out_count) + 32'(infl_q)) < (OutDepth + 32'(out_pop));
  assign gen_issue = gen_active_q && out_credit;
  assign gen_final = gen_issue && (gen_q.left == OneBeat);
  assign sel_take_o = sel_valid_i && (!gen_active_q || gen_final);
  assign gen_beat = gen_q.addr[OffW-1:BeatLog];

  // A bypass needs an idle output path (no select register, no generator), so its continuation
  // never meets a load from the select register or an advance.
  always_comb begin : p_gen
    gen_active_d = gen_active_q;
    gen_d = gen_q;
    if (byp_load_i) begin
      gen_active_d = byp_cont_valid_i;
      gen_d = byp_cont_i;
    end else if (sel_take_o) begin
      gen_active_d = 1'b1;
      gen_d = sel_i;
    end else if (gen_issue) begin
      gen_active_d = !gen_final;
      gen_d.addr = axl_fe_pkg::next_beat(axl_fe_pkg::PageW'(gen_q.addr), gen_q.size,
                                         axl_fe_pkg::PageW'(gen_q.wmask)) [OffW-1:0];
      gen_d.left = gen_q.left - OneBeat;
    end
  end

  assign gen_en = byp_load_i || sel_take_o || gen_issue;
  assign idle_o = !gen_active_q && !infl_q && (out_count == '0);
  assign rel_valid_o = gen_final;
  assign gen_o = gen_q;

  // Read in flight toward the output FIFO. A beat that overlaps a poisoned word answers SLVERR.
  always_comb begin : p_infl
    infl_d        = gen_issue || (byp_load_i && byp_second_valid_i);
    infl_nodata_d = gen_q.nodata;
    infl_meta_d   = '{id: gen_q.id, resp: gen_q.resp, last: gen_q.last && (gen_q.left == OneBeat)};
    if (axl_fe_pkg::beat_poisoned(gen_q.poison, gen_q.addr, gen_q.size)) begin
      infl_meta_d.resp = axl_pkg::AXL_RESP_SLVERR;
    end
    if (byp_load_i) begin
      infl_nodata_d = 1'b0;
      infl_meta_d   = byp_second_r_i;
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
    assign ram_re = gen_issue && !gen_q.nodata &&
        (gen_beat[BeatIdxW-1-:RamIdxW] == RamIdxW'(unsigned'(p)));
    axl_ram_2p #(
        .Width(RamW),
        .Depth(N)
    ) u_ram (
        .clk_i  (clk_i),
        .test_mode_i(test_mode_i),
        .we_i   (rsp_valid_i),
        .waddr_i(rsp_slot_i),
        .wdata_i(rsp_rdata_i[p*RamW+:RamW]),
        .re_i   (ram_re),
        .raddr_i(gen_q.slot),
        .rdata_o(ram_rdata[p])
    );
  end

  assign ram_beats = line_beats_t'(ram_rdata);

  // ---------------------------------------------------------------------------------------------
  // R output FIFO
  // ---------------------------------------------------------------------------------------------
  assign out_push  = infl_q || byp_load_i;

  // A bypass needs an empty in-flight register, so the registered infl_q selects the source:
  // when neither pushes, the FIFO ignores its input.
  always_comb begin : p_push
    if (!infl_q) begin
      push_data = byp_first_data_i;
      push_meta = byp_first_r_i;
    end else begin
      push_data = infl_byp_q ? byp_second_data_q_i : (infl_nodata_q ? '0 : ram_beats[infl_beat_q]);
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
      .test_mode_i(test_mode_i),
      .rst_ni     (rst_ni),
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
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      gen_active_q <= 1'b0;
      infl_q       <= 1'b0;
    end else begin
      gen_active_q <= gen_active_d;
      infl_q       <= infl_d;
    end
  end

  // Generator record, one clock-gated group.
  axl_cg_reg #(
      .Width($bits(rob_gen_t))
  ) u_gen_data (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(gen_en),
      .d_i(gen_d),
      .q_o(gen_q)
  );

  always_ff @(posedge clk_i) begin : p_infl_data
    if (infl_d) begin
      infl_beat_q   <= gen_beat;
      infl_meta_q   <= infl_meta_d;
      infl_nodata_q <= infl_nodata_d;
      infl_byp_q    <= byp_load_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_width, (DataW == 64) || (DataW == 128), "PortDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_ram_parts, RamPartsOk, "RamParts: a power of two, 2 to BeatsPerLine")

  // The bypass takes only an idle path.
  `AXL_ASSERT(a_byp_idle, byp_load_i |-> idle_o && !sel_valid_i)
  // The output FIFO never overflows: the credit rule covers the read in flight.
  `AXL_ASSERT_NEVER(a_out_overflow, out_push && !out_in_ready)
  `AXL_ASSERT_NEVER(a_out_collide, byp_load_i && infl_q)
  `AXL_ASSERT(a_gen_left, gen_active_q |-> gen_q.left != '0)
  `AXL_ASSERT_HANDSHAKE(a_r_hs, r_valid_o, r_ready_i, {r_o, r_data_o})
  `AXL_ASSERT_KNOWN(a_r_known, r_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
