// AW queue and head decode of the port front end's write path: four AWs (a head register and a
// FIFO behind it) and the checks of the head: AXI burst rules, atomic rules and fields, the
// scratchpad window and slot, the exclusive-write check, the burst's mode and response.
//
// The head is a register of its own, so the decode, the exclusive check and the write
// assembler's burst load start from flops. AW is refused during reset and in the first cycle
// after it.
// Latency: an AW is at the head one cycle after its handshake; the decode is combinational
// from the head register (and excl_chk_pass_i, the exclusive monitor's answer for the head).
// Handshakes: AW valid/ready; head valid/ready (hd_ready_i: the write assembler loads it).
`include "axl_assert.svh"

module axl_fe_aw_dec #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumWays = Cfg.NumWays,
    localparam int unsigned WayCntW = $clog2(NumWays + 1)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, active low
    input logic test_mode_i,  // scan test mode
    // AW channel
    input logic aw_valid_i,  // AW valid
    output logic aw_ready_o,  // AW queue has space
    input axl_pkg::axl_ax_t aw_i,  // AW payload
    // Scratchpad window
    // The window is aligned to its size: the base bits inside it are not compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::AddrW-1:0] spm_base_i,  // window base
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WayCntW-1:0] spm_num_ways_i,  // scratchpad ways
    // Exclusive monitor's answer for the head's exclusive write
    input logic excl_chk_pass_i,  // a slot matches
    // Queue head
    output logic hd_valid_o,  // the head holds an AW
    input logic hd_ready_i,  // the head is taken (the burst loads)
    output axl_pkg::axl_ax_t hd_o,  // the head
    output axl_fe_pkg::aw_dec_t dec_o  // its decode
);

  import axl_pkg::*;

  localparam int unsigned AwQueueDepth = 4;  // AWs waiting behind the current burst
  localparam int unsigned QCntW = $clog2(AwQueueDepth + 1);
  localparam int unsigned CntW = axl_fe_pkg::BeatCntW;
  localparam int unsigned BeatLog = $clog2(Cfg.PortDataW / 8);
  localparam int unsigned WinLog = $clog2(Cfg.CacheBytes);
  localparam int unsigned SpmSlotW = cfg_way_w(Cfg);
  localparam int unsigned SlotLsb = WinLog - SpmSlotW;
  localparam logic [CntW-1:0] OneBeat = CntW'(1'b1);

  // AW queue
  logic q_in_valid;
  logic q_in_ready;
  logic q_out_valid;
  logic [QCntW-1:0] q_count;  // AWs held: the head register and the FIFO behind it
  logic [QCntW-1:0] fifo_count;
  logic fifo_push;
  logic fifo_valid;
  logic fifo_pop;
  axl_ax_t fifo_hd;
  logic hd_load;  // the head register takes the next AW
  logic hd_valid_d;
  logic ready_en_q;
  // The AWCACHE bits other than write-allocate do not change a write.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_ax_t hd;  // queue head
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode of the queue head
  logic is_atomic;
  axl_atop_kind_e amo_kind;
  logic amo_is_cmp;
  logic amo_is_arith;
  logic amo_cmp2;  // 16-byte AtomicCompare in two beats of a 64-bit port
  logic amo_be;  // big-endian AtomicStore or AtomicLoad
  axl_amo_op_e amo_op;
  logic [2:0] opnd_log;  // log2 of the atomic operand bytes
  logic amo_err;
  logic needs_rob;  // atomic with an R response
  logic [CntW-1:0] ret_beats;  // R beats of a failed atomic
  logic proto_err;
  logic in_window;
  logic [SpmSlotW-1:0] spm_slot;
  logic spm_decerr;
  logic excl_try;  // legal exclusive write
  axl_fe_pkg::wr_mode_e hd_mode;
  axl_resp_e hd_resp;

  // ---------------------------------------------------------------------------------------------
  // AW queue
  // ---------------------------------------------------------------------------------------------
  // AW is refused during reset and in the first cycle after it: the queue count reads zero
  // while the top level's reset synchronizer still holds this unit in reset, and a handshake then
  // would be lost (the manager sees its own reset released earlier).
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ready_en
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  assign aw_ready_o = ready_en_q && (q_count != QCntW'(AwQueueDepth));
  assign q_in_valid = aw_valid_i && aw_ready_o;

  // The queue's head is a register of its own (the head decode, the exclusive check and the
  // burst load start from flops, not from a read pointer's select), with a FIFO of the other
  // entries behind it. An AW is visible at the head one cycle after its handshake, as with a
  // registered FIFO; the head refills from the FIFO, or from the AW input when the FIFO is
  // empty, in the cycle the head is taken.
  assign hd_load = (!q_out_valid || hd_ready_i) && (fifo_valid || q_in_valid);
  assign fifo_pop = (!q_out_valid || hd_ready_i) && fifo_valid;
  assign fifo_push = q_in_valid && !(hd_load && !fifo_valid);
  assign hd_valid_d = hd_load || (q_out_valid && !hd_ready_i);
  assign q_count = fifo_count + QCntW'(q_out_valid);

  axl_fifo #(
      .Width      ($bits(axl_ax_t)),
      .Depth      (AwQueueDepth - 1),
      .FallThrough(1'b0)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (q_in_ready),
      .in_data_i  (aw_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_hd),
      .count_o    (fifo_count[QCntW-2:0])
  );

  assign fifo_count[QCntW-1] = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hd_valid
    if (!rst_ni) begin
      q_out_valid <= 1'b0;
    end else begin
      q_out_valid <= hd_valid_d;
    end
  end

  axl_cg_reg #(
      .Width($bits(axl_ax_t))
  ) u_aw_head (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(hd_load),
      .d_i(fifo_valid ? fifo_hd : aw_i),
      .q_o(hd)
  );

  assign hd_valid_o = q_out_valid;
  assign hd_o = hd;
  assign dec_o = '{
          is_atomic: is_atomic,
          amo_op: amo_op,
          amo_cmp2: amo_cmp2,
          amo_be: amo_be,
          opnd_log: opnd_log,
          amo_err: amo_err,
          needs_rob: needs_rob,
          ret_beats: ret_beats,
          in_window: in_window,
          excl_try: excl_try,
          mode: hd_mode,
          resp: hd_resp
      };

  // ---------------------------------------------------------------------------------------------
  // Decode of the queue head
  // ---------------------------------------------------------------------------------------------
  // Atomic rules: INCR or WRAP, no AWLOCK, outside the scratchpad window, at most 8 bytes
  // (Store, Load, Swap) or 16 bytes outbound (Compare, two halves of 1 to 8 bytes), aligned to
  // the operand (half the outbound size for Compare); one beat, except a 16-byte Compare on a
  // 64-bit port (AWSIZE 3, AWLEN 1: INCR from the 16-byte aligned address, or WRAP from either
  // half). Both endiannesses are supported (AWATOP[3] of Store and Load; amo_be).
  always_comb begin : p_amo_decode
    is_atomic = (hd.atop != '0);
    amo_kind = axl_atop_kind_e'(hd.atop[5:4]);
    amo_is_arith = (amo_kind == AXL_ATOP_STORE) || (amo_kind == AXL_ATOP_LOAD);
    amo_is_cmp = (amo_kind == AXL_ATOP_SWCMP) && (hd.atop[3:0] == 4'b0001);
    if (amo_is_arith) begin
      amo_op = axl_amo_op_e'({1'b0, hd.atop[2:0]});
    end else begin
      amo_op = amo_is_cmp ? AXL_AMO_CMP : AXL_AMO_SWAP;
    end
    amo_be   = amo_is_arith && hd.atop[3];
    amo_cmp2 = amo_is_cmp && (BeatLog == 3) && (hd.size == 3'd3) && (hd.len == 8'd1);
    if (amo_is_cmp) begin
      opnd_log = amo_cmp2 ? 3'd3 : (hd.size - 3'd1);
    end else begin
      opnd_log = hd.size;
    end
    amo_err = 1'b0;
    if ((amo_kind == AXL_ATOP_SWCMP) && (hd.atop[3:1] != '0)) amo_err = 1'b1;
    if (amo_is_cmp ? ((hd.size == 3'd0) || (hd.size > 3'd4)) : (hd.size > 3'd3)) begin
      amo_err = 1'b1;
    end
    if (hd.size > 3'(BeatLog)) amo_err = 1'b1;
    if ((hd.addr[3:0] & axl_fe_pkg::size_mask(opnd_log) [3:0]) != '0) amo_err = 1'b1;
    if (amo_cmp2 && (hd.burst == AXL_BURST_INCR) && hd.addr[3]) amo_err = 1'b1;
    if (!((hd.burst == AXL_BURST_INCR) || (hd.burst == AXL_BURST_WRAP))) amo_err = 1'b1;
    if (((hd.len != '0) && !amo_cmp2) || hd.lock || in_window) amo_err = 1'b1;
    needs_rob = is_atomic && ((amo_kind == AXL_ATOP_LOAD) || (amo_kind == AXL_ATOP_SWCMP));
    // A failed atomic still returns its inbound beats (half the outbound ones for Compare).
    if (amo_is_cmp && (hd.len != '0)) begin
      ret_beats = (CntW'(hd.len) + OneBeat) >> 1;
    end else begin
      ret_beats = CntW'(hd.len) + OneBeat;
    end
  end

  always_comb begin : p_decode
    proto_err = axl_fe_pkg::burst_illegal(hd, 3'(BeatLog));
    in_window = (hd.addr[AddrW-1:WinLog] == spm_base_i[AddrW-1:WinLog]);
    spm_slot = hd.addr[SlotLsb+:SpmSlotW];
    spm_decerr = in_window && (WayCntW'(spm_slot) >= spm_num_ways_i);
    excl_try = hd.lock && !is_atomic && !proto_err && !spm_decerr && axl_fe_pkg::excl_legal(hd) &&
        axl_fe_pkg::excl_one_line(hd);
    // A normal burst decodes the scratchpad slot per line (line_decerr); an exclusive write is
    // one line, decided here.
    if (is_atomic) begin
      hd_mode = amo_err ? axl_fe_pkg::WrModeDrop : axl_fe_pkg::WrModeAmo;
      hd_resp = amo_err ? AXL_RESP_SLVERR : AXL_RESP_OKAY;
    end else if (proto_err) begin
      hd_mode = axl_fe_pkg::WrModeDrop;
      hd_resp = AXL_RESP_SLVERR;
    end else if (hd.lock && spm_decerr && axl_fe_pkg::excl_one_line(hd)) begin
      hd_mode = axl_fe_pkg::WrModeDrop;
      hd_resp = AXL_RESP_DECERR;
    end else if (hd.lock) begin
      // An exclusive write with a slot goes to its bank, which decides (EXOKAY comes with the
      // acknowledgement); one without a slot, or illegal, or over one line, fails here.
      hd_mode = (excl_try && excl_chk_pass_i) ? axl_fe_pkg::WrModeLine : axl_fe_pkg::WrModeDrop;
      hd_resp = AXL_RESP_OKAY;
    end else begin
      hd_mode = axl_fe_pkg::WrModeLine;
      hd_resp = AXL_RESP_OKAY;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_NEVER(a_aw_overflow, fifo_push && !q_in_ready)
  // Entries wait in the FIFO only behind a valid head.
  `AXL_ASSERT(a_aw_head, !q_out_valid |-> (fifo_count == '0))
  `AXL_ASSERT(a_hd_ready, hd_ready_i |-> q_out_valid)
  `AXL_ASSERT_HANDSHAKE(a_hd_hs, hd_valid_o, hd_ready_i, hd_o)
  `AXL_ASSERT_KNOWN(a_known, {aw_ready_o, hd_valid_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
