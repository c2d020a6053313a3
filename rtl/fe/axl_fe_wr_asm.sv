// Write burst assembler of the port front end: the AW queue and its checks (axl_fe_aw_dec),
// exclusive slot, W beat collection into a line buffer and one write line request per line
// touched, queued with its payload (axl_fe_wr_req_queue).
// An AW is loaded into the current-burst register when a write entry is free (and, for an
// atomic that returns data, a reorder slot is granted). W beats follow AW order; each beat is
// merged under its strobes, masked to the lanes of its address and size, into the line buffer.
// The last beat of a line pushes the merged line into a two-entry line request FIFO, so lines of
// one burst leave back to back. A burst that fails a check, or an exclusive write without a
// slot, consumes its data and issues nothing (mode DROP); a line in a scratchpad slot beyond the
// scratchpad ways is not issued and makes B DECERR. A burst ends on its (AWLEN+1)-th beat; a
// WLAST on another beat, or none on that one, marks the burst faulty: B SLVERR and no line
// request from that beat on. An atomic issues one AXL_OP_ATOMIC request
// with its operand at its lanes; for AtomicCompare the swap half is moved onto the compare
// half's lanes and the compare half goes to amo_cmp (a 16-byte Compare on a 64-bit port: the
// compare value is the first beat, the swap value the second).
// Latency: AW queue head -> current-burst register in one cycle; a W beat that ends a line
// -> request FIFO (registered) -> request multiplexer.
// Handshakes: AW and W valid/ready; line requests valid/ready from the FIFO; the write entry
// and reorder slot allocations fire with the burst load.
`include "axl_assert.svh"

module axl_fe_wr_asm #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned PortIdx = 0,  // index of this port (request src)
    localparam int unsigned DataW = Cfg.PortDataW,
    localparam int unsigned NumWays = Cfg.NumWays,
    localparam int unsigned WayCntW = $clog2(NumWays + 1),
    localparam int unsigned SlotW = axl_fe_pkg::RobSlotW,
    localparam int unsigned EntW = axl_fe_pkg::WrEntryW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, active low
    input logic test_mode_i,  // scan test mode
    // AW channel
    input logic aw_valid_i,  // AW valid
    output logic aw_ready_o,  // AW queue has space
    input axl_pkg::axl_ax_t aw_i,  // AW payload
    // W channel
    input logic w_valid_i,  // W valid
    output logic w_ready_o,  // W beat taken
    input logic [DataW-1:0] w_data_i,  // WDATA
    input logic [DataW/8-1:0] w_strb_i,  // WSTRB
    input logic w_last_i,  // WLAST, checked against AWLEN
    // Scratchpad window
    // The window is aligned to its size: the base bits inside it are not compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::AddrW-1:0] spm_base_i,  // window base
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumWays-1:0][axl_pkg::WayW-1:0] spm_way_i,  // way of each slot
    input logic [WayCntW-1:0] spm_num_ways_i,  // scratchpad ways
    // Write entries (B ordering)
    input logic ent_avail_i,  // a write entry is free
    input logic [EntW-1:0] ent_idx_i,  // that entry
    output logic ent_alloc_o,  // burst loaded: allocate
    output logic [axl_pkg::IdW-1:0] ent_alloc_id_o,  // AWID of the burst
    output axl_pkg::axl_resp_e ent_alloc_resp_o,  // response decided here
    output logic ent_issue_o,  // line request pushed
    output logic [EntW-1:0] ent_issue_idx_o,  // its entry
    output logic ent_done_o,  // last W beat consumed
    output logic [EntW-1:0] ent_done_idx_o,  // its entry
    output logic ent_err_o,  // the burst got an error (line DECERR, WLAST SLVERR)
    output logic [EntW-1:0] ent_err_idx_o,  // its entry
    output axl_pkg::axl_resp_e ent_err_resp_o,  // the error
    // Reorder slot of an atomic returning data
    output logic amo_alloc_req_o,  // slot needed
    input logic amo_alloc_gnt_i,  // slot granted
    input logic [SlotW-1:0] amo_alloc_slot_i,  // the slot
    output axl_fe_pkg::rob_meta_t amo_alloc_meta_o,  // slot attributes
    output logic nd_arrive_valid_o,  // failed atomic: data in, slot answers SLVERR
    output logic [SlotW-1:0] nd_arrive_slot_o,  // its slot
    // Exclusive monitor
    output logic excl_chk_try_o,  // the head is a one-line exclusive write
    output logic excl_chk_valid_o,  // ... loaded: the check takes effect
    output axl_fe_pkg::excl_rec_t excl_chk_o,  // its attributes
    input logic excl_chk_pass_i,  // a slot matches
    input logic [axl_pkg::ExclSlotW-1:0] excl_chk_slot_i,  // that slot
    input logic excl_chk_room_i,  // the exclusive write may pin its slot now
    output logic excl_drop_o,  // a checked exclusive write ended without its request
    output logic [axl_pkg::ExclSlotW-1:0] excl_drop_slot_o,  // its slot
    // Line requests: the header toward the request multiplexer; the payload stays here until
    // the request leaves the front end
    output logic req_valid_o,  // line request valid
    input logic req_ready_i,  // taken by the mux
    output axl_pkg::axl_req_cmd_t req_o,  // line request header
    output axl_pkg::axl_req_data_t pay_o,  // payload of the oldest request not yet on req_o
    input logic pay_pop_i  // that request leaves the front end
);

  import axl_pkg::*;

  localparam int unsigned PageW = axl_fe_pkg::PageW;
  localparam int unsigned CntW = axl_fe_pkg::BeatCntW;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatLog = $clog2(BeatBytes);
  localparam int unsigned BeatsPerLine = LineBytes / BeatBytes;
  localparam int unsigned BeatIdxW = $clog2(BeatsPerLine);
  localparam int unsigned WordsPerBeat = BeatBytes / 8;
  localparam int unsigned WinLog = $clog2(Cfg.CacheBytes);
  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned SpmSlotW = cfg_way_w(Cfg);
  localparam int unsigned SlotLsb = WinLog - SpmSlotW;
  localparam logic [CntW-1:0] OneBeat = CntW'(1'b1);
  localparam logic [BeatLog-1:0] LaneOne = BeatLog'(1'b1);

  typedef axl_fe_pkg::wr_mode_e mode_e;
  localparam mode_e ModeDrop = axl_fe_pkg::WrModeDrop;  // consume the data, issue nothing
  localparam mode_e ModeLine = axl_fe_pkg::WrModeLine;  // write (or scratchpad write) lines
  localparam mode_e ModeAmo = axl_fe_pkg::WrModeAmo;  // one atomic request

  // AW queue head and its decode
  // The AWCACHE bits other than write-allocate do not change a write.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_ax_t hd;  // queue head
  axl_fe_pkg::aw_dec_t dec;  // its decode
  /* verilator lint_on UNUSEDSIGNAL */
  logic hd_valid;
  logic [BankW-1:0] cur_bank;  // scratchpad bank of the current line

  // Current burst
  logic cur_valid_d, cur_valid_q;
  // Encoding as written: Yosys's FSM optimization did not finish on Gateway's whole top.
  (* fsm_encoding = "none" *)
  mode_e cur_mode_q;
  logic cur_spm_q;
  logic cur_ret_q;
  logic [SlotW-1:0] cur_slot_q;
  logic [EntW-1:0] cur_entry_q;
  logic [AddrW-1:PageW] cur_addr_hi_q;
  logic [PageW-1:0] cur_addr_d, cur_addr_q;  // page offset of the next beat
  logic [CntW-1:0] cur_left_d, cur_left_q;
  logic [2:0] cur_size_q;
  logic [PageW-1:0] cur_adv_q;  // address bits that advance (WRAP container)
  logic cur_wrap_line_q;  // WRAP inside one line: the burst is one segment
  logic [PartW-1:0] cur_part_q;
  axl_pf_hint_e cur_hint_q;
  logic [QosW-1:0] cur_qos_q;
  logic cur_alloc_q;
  logic [SpmSlotW-1:0] line_slot;  // scratchpad slot of the current line
  logic line_decerr;  // ... beyond the scratchpad ways
  logic [WayW-1:0] line_way;
  axl_amo_op_e cur_amo_op_q;
  logic [1:0] cur_amo_size_q;
  logic [OffW-1:0] cur_amo_off_q;  // AWADDR within the line (atomic)
  logic cur_cmp2_q;  // two-beat AtomicCompare
  logic cur_be_q;  // big-endian atomic
  logic cur_fault_d, cur_fault_q;  // a beat of the current burst had a wrong WLAST
  logic cur_last_d, cur_last_q;  // the next beat is the (AWLEN+1)-th, the last of the burst
  logic exp_last;  // the beat is the last of the burst
  logic wl_bad;  // WLAST disagrees with the beat count on this beat
  logic wl_err;  // ... the first such beat of the burst: one SLVERR event
  logic wl_stop;  // no line request on this beat: a wrong WLAST now or earlier
  logic amo_push;
  logic line_push;
  logic cur_excl_q;
  logic [ExclSlotW-1:0] cur_excl_slot_q;
  logic [2:0] cur_prot_q;
  logic load;
  logic w_fire;
  logic cur_finish;

  // Line buffer
  logic [LineBits-1:0] lb_data_q;
  logic [LineBytes-1:0] lb_strb_d, lb_strb_q;
  logic [LineBits-1:0] beat_line;
  logic [LineBytes-1:0] beat_strb;
  logic [LineBits-1:0] merged_data;
  logic [LineBytes-1:0] merged_strb;
  logic [BeatIdxW-1:0] beat_idx;
  logic [BeatBytes-1:0] lanes;
  logic seg_end;

  // Atomic operand
  logic [DataW-1:0] opnd_beat;
  logic [BeatBytes-1:0] opnd_lanes;
  logic [LineBytes-1:0] opnd_strb;
  logic [63:0] cmp_word_raw;
  logic [63:0] cmp_word;
  logic [7:0] cmp_lanes;

  // Line request toward the request queue
  logic lreq_push;
  logic lreq_in_ready;  // a payload entry is free and the header FIFO has room
  axl_req_t lreq;

  // ---------------------------------------------------------------------------------------------
  // AW queue and head decode
  // ---------------------------------------------------------------------------------------------
  axl_fe_aw_dec #(
      .Cfg(Cfg)
  ) u_aw_dec (
      .clk_i          (clk_i),
      .test_mode_i    (test_mode_i),
      .rst_ni         (rst_ni),
      .aw_valid_i     (aw_valid_i),
      .aw_ready_o     (aw_ready_o),
      .aw_i           (aw_i),
      .spm_base_i     (spm_base_i),
      .spm_num_ways_i (spm_num_ways_i),
      .excl_chk_pass_i(excl_chk_pass_i),
      .hd_valid_o     (hd_valid),
      .hd_ready_i     (load),
      .hd_o           (hd),
      .dec_o          (dec)
  );

  // The bank bits are the low line-address bits: they change from line to line of a burst.
  if (BankSelW == BankW) begin : gen_spm_bank
    assign cur_bank = cur_addr_q[OffW+:BankW];
  end else if (BankSelW > 0) begin : gen_spm_bank_narrow
    assign cur_bank = {{(BankW - BankSelW) {1'b0}}, cur_addr_q[OffW+:BankSelW]};
  end else begin : gen_spm_bank_one
    assign cur_bank = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Burst load
  // ---------------------------------------------------------------------------------------------
  // A burst follows the previous one without a gap; an atomic returning data waits for an idle
  // assembler, so its slot request depends on registered state only.
  // The beat count comes from AWLEN: the burst ends on its (AWLEN+1)-th beat whatever WLAST
  // says, so the next beat belongs to the next burst. WLAST is compared on every beat with the
  // registered last-beat flag (one XOR into the push gate); a disagreement marks the burst
  // faulty (wl_err once per burst, B SLVERR) and stops its line requests from that beat on.
  assign w_fire = w_valid_i && w_ready_o;
  assign exp_last = cur_last_q;
  assign wl_bad = w_fire && (w_last_i != exp_last);
  assign wl_err = wl_bad && !cur_fault_q;
  assign wl_stop = wl_bad || cur_fault_q;
  assign cur_finish = w_fire && exp_last;
  // The flag ends with its burst (the last beat clears it, also when the next burst loads).
  assign cur_fault_d = cur_finish ? 1'b0 : (cur_fault_q || wl_bad);
  assign amo_alloc_req_o = hd_valid && dec.needs_rob && !cur_valid_q && ent_avail_i;
  // An exclusive write whose slot cannot be pinned now waits at the head (axl_fe_excl).
  assign load = hd_valid && ent_avail_i && (!dec.excl_try || excl_chk_room_i) &&
      (dec.needs_rob ? amo_alloc_gnt_i : (!cur_valid_q || cur_finish));
  assign ent_alloc_o = load;
  assign ent_alloc_id_o = hd.id;
  assign ent_alloc_resp_o = dec.resp;
  assign excl_chk_try_o = hd_valid && dec.excl_try;
  assign excl_chk_valid_o = load && dec.excl_try;
  assign excl_chk_o = '{
          id: hd.id,
          addr: hd.addr,
          size: hd.size,
          len: hd.len[axl_fe_pkg::ExclLenW-1:0]
      };

  always_comb begin : p_amo_meta
    amo_alloc_meta_o = '0;
    amo_alloc_meta_o.id = hd.id;
    amo_alloc_meta_o.offset = hd.addr[OffW-1:0];
    amo_alloc_meta_o.beats = dec.amo_err ? dec.ret_beats : OneBeat;
    amo_alloc_meta_o.size = dec.opnd_log;
    amo_alloc_meta_o.wrap_mask = '1;
    amo_alloc_meta_o.last = 1'b1;
    amo_alloc_meta_o.no_data = dec.amo_err;
    amo_alloc_meta_o.err_resp = AXL_RESP_SLVERR;
    amo_alloc_meta_o.atomic = !dec.amo_err;
    amo_alloc_meta_o.wr_entry = ent_idx_i;
  end

  always_comb begin : p_cur_next
    cur_valid_d = cur_valid_q;
    cur_addr_d  = cur_addr_q;
    cur_left_d  = cur_left_q;
    cur_last_d  = cur_last_q;
    if (load) begin
      cur_valid_d = 1'b1;
      cur_addr_d  = hd.addr[PageW-1:0];
      cur_left_d  = CntW'(hd.len) + OneBeat;
      cur_last_d  = (hd.len == '0);
    end else if (w_fire) begin
      cur_valid_d = !cur_finish;
      if (!exp_last) begin
        cur_addr_d = axl_fe_pkg::next_beat(cur_addr_q, cur_size_q, cur_adv_q);
        cur_left_d = cur_left_q - OneBeat;
        cur_last_d = (cur_left_q == 2 * OneBeat);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W beat merge
  // ---------------------------------------------------------------------------------------------
  assign w_ready_o = cur_valid_q && lreq_in_ready;
  assign beat_idx = cur_addr_q[OffW-1:BeatLog];
  assign lanes = axl_fe_pkg::lane_mask(cur_addr_q[3:0], cur_size_q, 3'(BeatLog)) [BeatBytes-1:0];
  assign seg_end = exp_last || (!cur_wrap_line_q && ((cur_addr_q[OffW-1:0] | axl_fe_pkg::size_mask(
      cur_size_q
  ) [OffW-1:0]) == '1));

  always_comb begin : p_beat_line
    beat_line = {BeatsPerLine{w_data_i}};
    beat_strb = '0;
    for (int unsigned k = 0; k < BeatsPerLine; k++) begin
      if (beat_idx == BeatIdxW'(k)) beat_strb[k*BeatBytes+:BeatBytes] = w_strb_i & lanes;
    end
    for (int unsigned j = 0; j < LineBytes; j++) begin
      merged_data[j*8+:8] = beat_strb[j] ? beat_line[j*8+:8] : lb_data_q[j*8+:8];
    end
    merged_strb = lb_strb_q | beat_strb;
  end

  // The strobes restart with each line request; the data bytes are only used under them.
  always_comb begin : p_lb_strb
    lb_strb_d = lb_strb_q;
    if (w_fire && (cur_mode_q == ModeLine)) begin
      lb_strb_d = seg_end ? '0 : merged_strb;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Atomic operand
  // ---------------------------------------------------------------------------------------------
  // AtomicCompare (AMBA AXI specification, section "Atomic transactions", data and alignment
  // rules): the compare value is the half at the transaction address and the swap value the
  // other half, whether the address is the low end or the midpoint of the outbound data. In one
  // beat, byte lane i of the operand is therefore lane i XOR 2^amo_size of the beat. A 16-byte
  // Compare on a 64-bit port moves in two beats in address order from AWADDR (INCR from the
  // aligned start, or WRAP from the midpoint): the first beat, at AWADDR, is the compare value,
  // the second the swap value, each a whole beat.
  logic [BeatIdxW-1:0] amo_beat_idx;  // beat position of AWADDR in the line

  assign amo_beat_idx = cur_amo_off_q[OffW-1:BeatLog];

  always_comb begin : p_operand
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      logic [BeatLog-1:0] src;
      src = BeatLog'(i);
      if ((cur_amo_op_q == AXL_AMO_CMP) && !cur_cmp2_q) src = src ^ (LaneOne << cur_amo_size_q);
      opnd_beat[i*8+:8] = w_data_i[{src, 3'b000}+:8];
    end
    opnd_lanes = axl_fe_pkg::lane_mask(cur_amo_off_q[3:0], {1'b0, cur_amo_size_q},
                                       3'(BeatLog)) [BeatBytes-1:0];
    opnd_strb = '0;
    for (int unsigned k = 0; k < BeatsPerLine; k++) begin
      if (amo_beat_idx == BeatIdxW'(k)) opnd_strb[k*BeatBytes+:BeatBytes] = opnd_lanes;
    end
  end

  // The compare value stays at its lanes of the 64-bit word that holds the address.
  if (WordsPerBeat > 1) begin : gen_cmp_word
    logic [WordsPerBeat-1:0][63:0] w_words;
    logic [WordsPerBeat-1:0][ 7:0] word_lanes;
    for (genvar k = 0; k < WordsPerBeat; k++) begin : gen_word
      assign w_words[k] = w_data_i[k*64+:64];
      assign word_lanes[k] = opnd_lanes[k*8+:8];
    end
    assign cmp_word_raw = w_words[cur_amo_off_q[BeatLog-1:3]];
    assign cmp_lanes = word_lanes[cur_amo_off_q[BeatLog-1:3]];
  end else begin : gen_cmp_word1
    logic [63:0] cmp_beat_q;  // first beat of a two-beat Compare: the compare value

    always_ff @(posedge clk_i) begin : p_cmp_beat
      if (w_fire && cur_cmp2_q && !exp_last) begin
        cmp_beat_q <= w_data_i[63:0];
      end
    end

    assign cmp_word_raw = cur_cmp2_q ? cmp_beat_q : w_data_i[63:0];
    assign cmp_lanes = opnd_lanes[7:0];
  end

  always_comb begin : p_cmp_mask
    for (int unsigned j = 0; j < 8; j++) begin
      cmp_word[j*8+:8] = cmp_lanes[j] ? cmp_word_raw[j*8+:8] : 8'h00;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line request
  // ---------------------------------------------------------------------------------------------
  // The scratchpad slot is decoded per line: slots under 4 KiB change inside a burst.
  // Only the slot bits of the line address are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AddrW-1:0] line_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  assign line_addr = {cur_addr_hi_q, cur_addr_q};
  assign line_slot = line_addr[SlotLsb+:SpmSlotW];
  assign line_decerr = cur_spm_q && (WayCntW'(line_slot) >= spm_num_ways_i);
  assign line_way = cur_spm_q ? spm_way_i[line_slot] : '0;

  assign line_push = w_fire && seg_end && (cur_mode_q == ModeLine) && !line_decerr && !wl_stop;
  assign amo_push = w_fire && (cur_mode_q == ModeAmo) && exp_last && !wl_stop;
  assign lreq_push = line_push || amo_push;

  always_comb begin : p_lreq
    lreq = '0;
    lreq.src = axl_src_e'(PortIdx);
    lreq.tag = {axl_fe_pkg::TagKindWr, (ReqTagW - 1)'(cur_entry_q)};
    lreq.part = cur_part_q;
    lreq.pf_hint = cur_hint_q;
    lreq.qos = cur_qos_q;
    lreq.alloc = cur_alloc_q;
    lreq.bank_valid = cur_spm_q;
    lreq.bank = cur_bank;
    lreq.way = line_way;
    lreq.prot = cur_prot_q;
    lreq.excl = cur_excl_q;
    lreq.excl_slot = cur_excl_slot_q;
    if (cur_mode_q == ModeAmo) begin
      lreq.op = AXL_OP_ATOMIC;
      lreq.addr = {cur_addr_hi_q, cur_addr_q[PageW-1:OffW], cur_amo_off_q};
      lreq.amo_be = cur_be_q;
      if (cur_ret_q) lreq.tag = {axl_fe_pkg::TagKindRob, cur_slot_q};
      lreq.wdata = {BeatsPerLine{opnd_beat}};
      lreq.wstrb = opnd_strb;
      lreq.amo_op = cur_amo_op_q;
      lreq.amo_size = cur_amo_size_q;
      lreq.amo_ret = cur_ret_q;
      lreq.amo_cmp = (cur_amo_op_q == AXL_AMO_CMP) ? cmp_word : '0;
    end else begin
      lreq.op = cur_spm_q ? AXL_OP_SPM_WRITE : AXL_OP_WRITE;
      lreq.addr = {cur_addr_hi_q, cur_addr_q[PageW-1:OffW], OffW'(0)};
      lreq.wdata = merged_data;
      lreq.wstrb = merged_strb;
    end
  end

  // The header goes through a FIFO to the request multiplexer; the payload is written once,
  // into the payload store, and read from there onto req_o while its request leaves.
  axl_fe_wr_req_queue u_req_queue (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .rst_ni     (rst_ni),
      .in_ready_o (lreq_in_ready),
      .push_i     (lreq_push),
      .req_i      (lreq),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_o      (req_o),
      .pay_o      (pay_o),
      .pay_pop_i  (pay_pop_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Write entry events
  // ---------------------------------------------------------------------------------------------
  assign ent_issue_o = lreq_push;
  assign ent_issue_idx_o = cur_entry_q;
  assign ent_done_o = cur_finish;
  assign ent_done_idx_o = cur_entry_q;
  assign ent_err_o = wl_err || (w_fire && seg_end && (cur_mode_q == ModeLine) && line_decerr &&
                                !wl_stop);
  assign ent_err_idx_o = cur_entry_q;
  assign ent_err_resp_o = wl_err ? AXL_RESP_SLVERR : AXL_RESP_DECERR;
  // An atomic with an R slot that ends without its request (failed checks, or WLAST wrong)
  // lets its slot send SLVERR beats.
  assign nd_arrive_valid_o = cur_finish && cur_ret_q && !amo_push;
  assign nd_arrive_slot_o = cur_slot_q;
  // A checked exclusive write is one line: it pushes its request on its last beat or never.
  assign excl_drop_o = cur_finish && cur_excl_q && !line_push;
  assign excl_drop_slot_o = cur_excl_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_left_q  <= '0;
      cur_last_q  <= 1'b0;
      cur_mode_q  <= ModeDrop;
      cur_fault_q <= 1'b0;
      lb_strb_q   <= '0;
    end else begin
      cur_valid_q <= cur_valid_d;
      cur_fault_q <= cur_fault_d;
      cur_left_q  <= cur_left_d;
      cur_last_q  <= cur_last_d;
      lb_strb_q   <= lb_strb_d;
      if (load) cur_mode_q <= dec.mode;
    end
  end

  always_ff @(posedge clk_i) begin : p_cur_data
    if (load || w_fire) begin
      cur_addr_q <= cur_addr_d;
    end
  end

  // The burst's attributes change only at its load, and the line buffer only with a beat of a
  // write burst: one clock-gated group each, whose enable drives one gate, not a multiplexer per
  // bit.
  axl_fe_pkg::wr_burst_t cur_d;
  axl_fe_pkg::wr_burst_t cur_q;

  always_comb begin : p_cur_attr
    cur_d = '{
        spm: dec.in_window,
        ret: dec.needs_rob,
        slot: amo_alloc_slot_i,
        entry: ent_idx_i,
        addr_hi: hd.addr[AddrW-1:PageW],
        size: hd.size,
        adv: (hd.burst == AXL_BURST_WRAP) ? axl_fe_pkg::wrap_mask(hd.len[3:0], hd.size) : '1,
        wrap_line:
        (
        hd.burst == AXL_BURST_WRAP
        ) && (
        axl_fe_pkg::wrap_mask(hd.len[3:0], hd.size) [PageW-1:OffW] == '0
        ),
        part: axl_fe_pkg::user_part(hd.user, Cfg.NumParts),
        hint: axl_fe_pkg::user_pf_hint(hd.user),
        qos: hd.qos,
        alloc: dec.is_atomic || hd.cache[3],
        amo_op: dec.amo_op,
        amo_size: dec.opnd_log[1:0],
        excl: dec.excl_try && excl_chk_pass_i,
        excl_slot: excl_chk_slot_i,
        prot: hd.prot,
        amo_off: hd.addr[OffW-1:0],
        cmp2: dec.amo_cmp2,
        be: dec.amo_be
    };
  end

  axl_cg_reg #(
      .Width($bits(axl_fe_pkg::wr_burst_t))
  ) u_cur_attr (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(load),
      .d_i(cur_d),
      .q_o(cur_q)
  );

  assign cur_spm_q = cur_q.spm;
  assign cur_ret_q = cur_q.ret;
  assign cur_slot_q = cur_q.slot;
  assign cur_entry_q = cur_q.entry;
  assign cur_addr_hi_q = cur_q.addr_hi;
  assign cur_size_q = cur_q.size;
  assign cur_adv_q = cur_q.adv;
  assign cur_wrap_line_q = cur_q.wrap_line;
  assign cur_part_q = cur_q.part;
  assign cur_hint_q = cur_q.hint;
  assign cur_qos_q = cur_q.qos;
  assign cur_alloc_q = cur_q.alloc;
  assign cur_amo_op_q = cur_q.amo_op;
  assign cur_amo_size_q = cur_q.amo_size;
  assign cur_excl_q = cur_q.excl;
  assign cur_excl_slot_q = cur_q.excl_slot;
  assign cur_prot_q = cur_q.prot;
  assign cur_amo_off_q = cur_q.amo_off;
  assign cur_cmp2_q = cur_q.cmp2;
  assign cur_be_q = cur_q.be;

  axl_cg_reg #(
      .Width(LineBits)
  ) u_line_buf (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(w_fire && (cur_mode_q == ModeLine)),
      .d_i(merged_data),
      .q_o(lb_data_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_port, PortIdx < Cfg.NumPorts, "PortIdx beyond NumPorts")
  `AXL_ELAB_CHECK(gen_chk_width, (DataW == 64) || (DataW == 128), "PortDataW must be 64 or 128")
  // A wrong WLAST is the requester's protocol error, flagged (cur_fault_q, B SLVERR) and never
  // asserted on here. No request leaves from the faulty beat on; the fault flag lives only
  // inside a burst; a burst ends on its counted last beat.
  `AXL_ASSERT_NEVER(a_push_after_err, lreq_push && wl_stop)
  `AXL_ASSERT(a_fault_in_burst, cur_fault_q |-> cur_valid_q)
  `AXL_ASSERT(a_last_flag, cur_valid_q |-> (cur_last_q == (cur_left_q == OneBeat)))
  `AXL_ASSERT_NEVER(a_ent_two_events, ent_err_o && !ent_alloc_o && !cur_valid_q)
  `AXL_ASSERT(a_amo_gnt, amo_alloc_gnt_i |-> amo_alloc_req_o)
  `AXL_ASSERT(a_amo_req_stable, amo_alloc_req_o && !amo_alloc_gnt_i |=> amo_alloc_req_o)
  `AXL_ASSERT(a_cur_left, cur_valid_q |-> cur_left_q != '0)
  logic amo_beats_ok;  // an atomic burst has one beat left, or two for the two-beat Compare
  assign amo_beats_ok = (cur_left_q == OneBeat) || (cur_cmp2_q && (cur_left_q == 2 * OneBeat));
  `AXL_ASSERT(a_amo_beats, cur_valid_q && (cur_mode_q == ModeAmo) |-> amo_beats_ok)
  `AXL_ASSERT_KNOWN(a_known, {w_ready_o, req_valid_o, ent_alloc_o, amo_alloc_req_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
