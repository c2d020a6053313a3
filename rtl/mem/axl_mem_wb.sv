// Memory-side manager, write-back path: round-robin arbitration among the served banks'
// write-backs, the tracking table of outstanding write-backs, and the AXI AW, W and B channels.
//
// An accepted write-back takes a tracking entry (line, AWID), puts its AW into the AW spill
// register and its line and strobes into a two-line buffer (words of an axl_ram_2p; the first
// beat of a line that is the head at once also in a register) from which the W channel streams
// MemDataW beats back to back, burst after burst. AW is one INCR burst of one line from the
// line base; AWID = {local bank index, write-back record}; AWQOS and AWPROT from
// wb_qos_i and wb_prot_i. W beats follow AW order; W never waits for AW acceptance, nor AW for
// W. WUSER of a beat is the write-back's poison flags of the beat's 64-bit words.
// B: the response is registered, retires the tracking entry with its ID and returns to the
// bank named in the ID as a write-back acknowledgement one cycle later. Acknowledgements are
// never back-pressured, so b_ready_o is high whenever out of reset.
// Same-line check: chk_match_o flags the entries holding chk_line_i, including the entry taken
// in this cycle, with one parallel compare per entry; axl_mem_ar registers it.
// Latency: write-back handshake to aw_valid_o one cycle, to the first w_valid_o two cycles.
// wb_ready_o depends on wb_valid_i (through the arbiter) and on flops only.
`include "axl_assert.svh"

module axl_mem_wb #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned MemIdx = 0,  // manager port index
    localparam int unsigned NumLocal = axl_mem_pkg::mem_local_banks(
        Cfg.NumBanks, Cfg.NumMemPorts
    ),  // served banks
    localparam int unsigned TblDepth = axl_mem_pkg::mem_wb_track(
        Cfg.NumBanks, Cfg.NumMemPorts, axl_pkg::cfg_wb_out(Cfg)
    )  // write-backs tracked
) (
    input  logic                                          clk_i,           // clock
    input  logic                                          rst_ni,          // asynchronous reset
    input  logic                                          test_mode_i,     // scan test mode
    // Write-backs from the served banks
    input  logic                 [          NumLocal-1:0] wb_valid_i,      // write-back request
    output logic                 [          NumLocal-1:0] wb_ready_o,      // write-back accepted
    input  axl_pkg::axl_wb_req_t [          NumLocal-1:0] wb_i,            // line, data, strobes
    // Write-back acknowledgements to the served banks (always accepted)
    output logic                 [          NumLocal-1:0] wb_ack_valid_o,  // acknowledgement
    output axl_pkg::axl_wb_ack_t [          NumLocal-1:0] wb_ack_o,        // index, response
    // Write-back attributes (register values)
    input  logic                 [     axl_pkg::QosW-1:0] wb_qos_i,        // AWQOS
    input  logic                 [                   2:0] wb_prot_i,       // AWPROT
    // Same-line check for refills (axl_mem_ar)
    input  logic                 [axl_pkg::LineAddrW-1:0] chk_line_i,      // refill line
    output logic                 [          TblDepth-1:0] chk_match_o,     // entries of it
    output logic                 [          TblDepth-1:0] wbt_retire_o,    // answered on B now
    // AXI write address channel
    output logic                                          aw_valid_o,      // AW valid
    input  logic                                          aw_ready_i,      // AW ready
    output axl_pkg::axl_ax_t                              aw_o,            // AW payload
    // AXI write data channel
    output logic                                          w_valid_o,       // W valid
    input  logic                                          w_ready_i,       // W ready
    output logic                 [      Cfg.MemDataW-1:0] w_data_o,        // W data
    output logic                 [    Cfg.MemDataW/8-1:0] w_strb_o,        // W strobes
    output logic                 [   Cfg.MemDataW/64-1:0] w_poison_o,      // WUSER poison
    output logic                                          w_last_o,        // W last
    // AXI write response channel
    input  logic                                          b_valid_i,       // B valid
    output logic                                          b_ready_o,       // B ready
    input  axl_pkg::axl_b_t                               b_i              // B ID, response
);

  import axl_pkg::*;

  localparam int unsigned LbW = idx_w(NumLocal);  // local bank index width
  localparam int unsigned TblIdxW = idx_w(TblDepth);
  localparam int unsigned NumWbOut = cfg_wb_out(Cfg);  // write-backs outstanding per bank
  localparam int unsigned Beats = cfg_mem_beats(Cfg);  // manager beats per line
  localparam int unsigned BeatW = idx_w(Beats);
  localparam int unsigned ByteOffW = $clog2(Cfg.MemDataW / 8);  // byte offset within a beat
  localparam int unsigned StrbW = Cfg.MemDataW / 8;
  localparam int unsigned PoisonW = Cfg.MemDataW / 64;  // poison flags per beat
  localparam int unsigned PortSelW = axl_mem_pkg::mem_port_sel_w(Cfg.NumMemPorts);
  localparam int unsigned BufLines = 2;  // line buffer: one streaming, one waiting
  localparam logic [7:0] BurstLen = 8'(Beats - 1);  // AxLEN of one line
  localparam logic [2:0] BurstSize = 3'(ByteOffW);  // AxSIZE of one beat
  localparam logic [BeatW-1:0] LastBeat = BeatW'(Beats - 1);
  localparam logic [BeatW-1:0] BeatOne = 1;
  // Normal non-cacheable bufferable: the cache is the last level of caching for this memory.
  localparam logic [3:0] MemAxCache = 4'b0011;

  typedef struct packed {
    logic [LineBits-1:0]     data;
    logic [LineBytes-1:0]    strb;
    logic [WordsPerLine-1:0] poison;
  } wline_t;

  typedef struct packed {
    logic [Cfg.MemDataW-1:0] data;
    logic [StrbW-1:0]        strb;
    logic [PoisonW-1:0]      poison;
    logic                    last;
  } wbeat_t;

  // ---------------------------------------------------------------------------------------------
  // Arbitration among the served banks and acceptance
  // ---------------------------------------------------------------------------------------------
  logic [ NumLocal-1:0] arb_gnt;
  logic [      LbW-1:0] arb_idx;
  logic                 arb_valid;
  logic                 can_accept;  // tracking entry, line buffer and AW register have room
  logic                 accept;
  logic [LineAddrW-1:0] winner_line;
  logic [   WbIdxW-1:0] winner_wb;
  logic [   MemIdW-1:0] winner_id;
  logic                 tbl_free_valid;
  logic [  TblIdxW-1:0] tbl_free_idx;
  logic                 buf_ready;
  logic                 aw_in_ready;

  axl_rr_arb #(
      .N(NumLocal)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wb_valid_i),
      .advance_i  (accept),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_idx),
      .gnt_valid_o(arb_valid)
  );

  // The bank field is not needed: the arbiter index is the local bank (checked below).
  assign winner_line = wb_i[arb_idx].line;
  assign winner_wb = wb_i[arb_idx].wb;
  assign winner_id[MemIdW-1:axl_mem_pkg::IdBankLsb] = BankW'(arb_idx);
  assign winner_id[axl_mem_pkg::IdBankLsb-1:0] = winner_wb;
  assign can_accept = tbl_free_valid && buf_ready && aw_in_ready;
  assign accept = arb_valid && can_accept;
  assign wb_ready_o = can_accept ? arb_gnt : '0;

  // ---------------------------------------------------------------------------------------------
  // Tracking table of outstanding write-backs (accepted, B not yet received)
  // ---------------------------------------------------------------------------------------------
  logic   [TblDepth-1:0]                tbl_valid_d;
  logic   [TblDepth-1:0]                tbl_valid_q;
  logic   [TblDepth-1:0][LineAddrW-1:0] tbl_line_q;
  logic   [TblDepth-1:0][   MemIdW-1:0] tbl_id_q;
  logic   [TblDepth-1:0]                tbl_alloc;  // entry taken in this cycle
  logic   [TblDepth-1:0]                tbl_retire;  // entry answered in this cycle
  logic                                 alloc_same_line;
  logic                                 b_valid_q;
  axl_b_t                               b_q;

  axl_prio_enc #(
      .N(TblDepth)
  ) u_free_enc (
      .in_i   (~tbl_valid_q),
      .idx_o  (tbl_free_idx),
      .valid_o(tbl_free_valid)
  );

  assign alloc_same_line = (winner_line == chk_line_i);

  for (genvar e = 0; e < TblDepth; e++) begin : gen_tbl
    assign tbl_alloc[e] = accept && (tbl_free_idx == TblIdxW'(unsigned'(e)));
    assign tbl_retire[e] = b_valid_q && tbl_valid_q[e] && (tbl_id_q[e] == b_q.id);
    assign tbl_valid_d[e] = (tbl_valid_q[e] && !tbl_retire[e]) || tbl_alloc[e];
    // A write-back accepted in the same cycle as the refill counts as earlier.
    assign chk_match_o[e] = (tbl_valid_q[e] && (tbl_line_q[e] == chk_line_i))
        || (tbl_alloc[e] && alloc_same_line);

    // Line and ID of the entry, loaded at its allocation (one clock gate per entry).
    axl_cg_reg #(
        .Width(LineAddrW + MemIdW)
    ) u_tbl_data (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (tbl_alloc[e]),
        .d_i        ({winner_line, winner_id}),
        .q_o        ({tbl_line_q[e], tbl_id_q[e]})
    );
  end

  assign wbt_retire_o = tbl_retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_tbl_ctrl
    if (!rst_ni) begin
      tbl_valid_q <= '0;
    end else begin
      tbl_valid_q <= tbl_valid_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AW register
  // ---------------------------------------------------------------------------------------------
  axl_ax_t aw_in;

  always_comb begin
    aw_in       = '0;
    aw_in.id    = winner_id;
    aw_in.addr  = {winner_line, OffW'(0)};
    aw_in.len   = BurstLen;
    aw_in.size  = BurstSize;
    aw_in.burst = AXL_BURST_INCR;
    aw_in.cache = MemAxCache;
    aw_in.prot  = wb_prot_i;
    aw_in.qos   = wb_qos_i;
  end

  axl_spill_reg #(
      .Width($bits(axl_ax_t))
  ) u_aw_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (accept),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Line buffer and W streaming
  // ---------------------------------------------------------------------------------------------
  // The waiting lines are words of an axl_ram_2p (BufLines words of one line), written at
  // acceptance. The head line's word is read in the cycle before the line becomes the head (the
  // cycle its predecessor sends its last beat) and stays on the RAM's read port while its beats
  // stream (the wrapper holds read data until the next read). A line accepted into an empty
  // buffer, or in the cycle the only line sends its last beat, is the head in the next cycle,
  // before the RAM can return it: its first beat is taken from wb_i into the first-beat register,
  // and its word is read in its first cycle as the head, in time for its second beat. So W sees
  // the timing of a flop line buffer: the first beat two cycles after the handshake, bursts back
  // to back. No address is read and written in one cycle (the head pointer and the write pointer
  // differ whenever a line is written while another is read).
  localparam int unsigned BufPtrW = idx_w(BufLines);
  localparam int unsigned BufCountW = $clog2(BufLines + 1);
  localparam logic [BufPtrW-1:0] BufLastPtr = BufPtrW'(BufLines - 1);
  localparam logic [BufPtrW-1:0] BufPtrOne = 1;
  localparam logic [BufCountW-1:0] BufFull = BufCountW'(BufLines);
  localparam logic [BufCountW-1:0] BufCountOne = 1;

  typedef struct packed {
    logic [Cfg.MemDataW-1:0] data;
    logic [StrbW-1:0]        strb;
    logic [PoisonW-1:0]      poison;
  } wpay_t;

  wline_t                      buf_in;
  logic   [$bits(wline_t)-1:0] buf_rdata_bits;
  wline_t                      buf_rdata;  // word of the last read: the head line
  logic   [       BufPtrW-1:0] buf_wr_ptr_d;
  logic   [       BufPtrW-1:0] buf_wr_ptr_q;
  logic   [       BufPtrW-1:0] buf_rd_ptr_d;
  logic   [       BufPtrW-1:0] buf_rd_ptr_q;  // head line
  logic   [     BufCountW-1:0] buf_count_d;
  logic   [     BufCountW-1:0] buf_count_q;
  logic                        buf_valid;
  logic                        buf_pop;
  logic                        buf_re;  // read the word of the next cycle's head
  logic                        first_load;  // the accepted line is the head next cycle
  logic                        head_first_d;
  logic                        head_first_q;  // the head's first beat is in first_q
  logic                        rd_head_q;  // read the head's word now (it came in first_q)
  wpay_t                       first_in;
  wpay_t                       first_q;  // first beat of a head that bypassed the RAM
  logic   [         BeatW-1:0] w_beat_d;
  logic   [         BeatW-1:0] w_beat_q;  // next beat of the head line
  wbeat_t                      w_in;
  logic                        w_in_ready;
  logic                        w_fire;
  wbeat_t                      w_out;

  assign buf_in.data = wb_i[arb_idx].data;
  assign buf_in.strb = wb_i[arb_idx].strb;
  assign buf_in.poison = wb_i[arb_idx].poison;

  assign buf_ready = (buf_count_q != BufFull);
  assign buf_valid = (buf_count_q != '0);
  // Accepted while the buffer is empty or its only line leaves in this cycle (accept needs
  // room, so at most one line is held then).
  assign first_load = accept && (!buf_valid || buf_pop);
  assign buf_re = rd_head_q || (buf_pop && (buf_count_q > BufCountOne));

  always_comb begin
    buf_wr_ptr_d = buf_wr_ptr_q;
    if (accept) begin
      buf_wr_ptr_d = (buf_wr_ptr_q == BufLastPtr) ? '0 : buf_wr_ptr_q + BufPtrOne;
    end
  end

  always_comb begin
    buf_rd_ptr_d = buf_rd_ptr_q;
    if (buf_pop) begin
      buf_rd_ptr_d = (buf_rd_ptr_q == BufLastPtr) ? '0 : buf_rd_ptr_q + BufPtrOne;
    end
  end

  always_comb begin
    buf_count_d = buf_count_q;
    if (accept && !buf_pop) begin
      buf_count_d = buf_count_q + BufCountOne;
    end else if (buf_pop && !accept) begin
      buf_count_d = buf_count_q - BufCountOne;
    end
  end

  assign head_first_d = first_load || (head_first_q && !buf_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_buf_ctrl
    if (!rst_ni) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
      head_first_q <= 1'b0;
      rd_head_q    <= 1'b0;
    end else begin
      buf_wr_ptr_q <= buf_wr_ptr_d;
      buf_rd_ptr_q <= buf_rd_ptr_d;
      buf_count_q  <= buf_count_d;
      head_first_q <= head_first_d;
      rd_head_q    <= first_load;
    end
  end

  // Line storage on macros with AXL_ASAP7 whatever its size (FlopMaxBits 0).
  axl_ram_2p #(
      .Width      ($bits(wline_t)),
      .Depth      (BufLines),
      .FlopMaxBits(0)
  ) u_line_buf (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .we_i       (accept),
      .waddr_i    (buf_wr_ptr_q),
      .wdata_i    (buf_in),
      .re_i       (buf_re),
      .raddr_i    (buf_rd_ptr_d),
      .rdata_o    (buf_rdata_bits)
  );

  assign buf_rdata = wline_t'(buf_rdata_bits);

  // The beat of the accepted line that goes out first.
  assign first_in.data = buf_in.data[Cfg.MemDataW-1:0];
  assign first_in.strb = buf_in.strb[StrbW-1:0];
  assign first_in.poison = buf_in.poison[PoisonW-1:0];

  axl_cg_reg #(
      .Width($bits(wpay_t))
  ) u_first (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (first_load),
      .d_i        (first_in),
      .q_o        (first_q)
  );

  // The head line viewed as beats.
  typedef logic [Beats-1:0][Cfg.MemDataW-1:0] beats_t;
  typedef logic [Beats-1:0][StrbW-1:0] strbs_t;
  typedef logic [Beats-1:0][PoisonW-1:0] poisons_t;
  beats_t   head_beats;
  strbs_t   head_strbs;
  poisons_t head_poisons;
  logic     beat_from_first;  // the head's first beat, from first_q

  assign head_beats      = beats_t'(buf_rdata.data);
  assign head_strbs      = strbs_t'(buf_rdata.strb);
  assign head_poisons    = poisons_t'(buf_rdata.poison);
  assign beat_from_first = head_first_q && (w_beat_q == '0);

  always_comb begin
    if (beat_from_first) begin
      w_in.data   = first_q.data;
      w_in.strb   = first_q.strb;
      w_in.poison = first_q.poison;
    end else begin
      w_in.data   = head_beats[w_beat_q];
      w_in.strb   = head_strbs[w_beat_q];
      w_in.poison = head_poisons[w_beat_q];
    end
    w_in.last = (w_beat_q == LastBeat);
  end

  assign w_fire   = buf_valid && w_in_ready;
  assign buf_pop  = w_fire && w_in.last;
  // Beats is a power of two: the beat counter wraps to zero after the last beat.
  assign w_beat_d = w_fire ? w_beat_q + BeatOne : w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_w_beat
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else begin
      w_beat_q <= w_beat_d;
    end
  end

  axl_spill_reg #(
      .Width($bits(wbeat_t))
  ) u_w_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (buf_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_out)
  );

  assign w_data_o   = w_out.data;
  assign w_strb_o   = w_out.strb;
  assign w_poison_o = w_out.poison;
  assign w_last_o   = w_out.last;

  // ---------------------------------------------------------------------------------------------
  // B register and acknowledgements
  // ---------------------------------------------------------------------------------------------
  logic                       b_ready_q;  // low in reset only
  logic                       b_take;
  logic        [     LbW-1:0] b_bank;  // local bank named in BID
  logic        [NumLocal-1:0] ack_valid_q;
  axl_wb_ack_t [NumLocal-1:0] ack_q;

  assign b_take = b_valid_i && b_ready_q;
  assign b_ready_o = b_ready_q;
  assign b_bank = b_q.id[axl_mem_pkg::IdBankLsb+:LbW];

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_b_ctrl
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      b_valid_q <= b_take;
    end
  end

  axl_cg_reg #(
      .Width($bits(axl_b_t))
  ) u_b_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (b_take),
      .d_i        (b_i),
      .q_o        (b_q)
  );

  for (genvar l = 0; l < NumLocal; l++) begin : gen_ack
    logic ack_set;
    assign ack_set = b_valid_q && (b_bank == LbW'(unsigned'(l)));

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_ack_ctrl
      if (!rst_ni) begin
        ack_valid_q[l] <= 1'b0;
      end else begin
        ack_valid_q[l] <= ack_set;
      end
    end

    axl_wb_ack_t ack_d;
    assign ack_d.wb   = b_q.id[WbIdxW-1:0];
    assign ack_d.resp = axl_mem_pkg::resp_merge(AXL_RESP_OKAY, b_q.resp);

    axl_cg_reg #(
        .Width($bits(axl_wb_ack_t))
    ) u_ack_data (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (ack_set),
        .d_i        (ack_d),
        .q_o        (ack_q[l])
    );
  end

  assign wb_ack_valid_o = ack_valid_q;
  assign wb_ack_o = ack_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "Cfg is not a legal configuration")
  `AXL_ELAB_CHECK(gen_chk_idx, MemIdx < Cfg.NumMemPorts, "MemIdx must be below NumMemPorts")
  `AXL_ELAB_CHECK(gen_chk_beats, (Beats == 4) || (Beats == 8), "MemDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_id, (WbIdxW == axl_mem_pkg::IdBankLsb) && (BankW + WbIdxW <= MemIdW),
                  "write ID layout: {local bank, record} must fill MemIdW")
  `AXL_ELAB_CHECK(gen_chk_tbl_depth, TblDepth >= 1, "at least one tracking entry")

`ifndef AXL_ASSERT_OFF
  logic [TblDepth-1:0] id_in_use;  // entries holding the ID of the write-back being accepted
  logic [BeatW-1:0]    chk_w_beats_q;  // W beats of the current burst on the port

  logic [TblDepth-1:0] line_in_use;  // entries holding the line being accepted

  for (genvar e = 0; e < TblDepth; e++) begin : gen_chk_tbl
    assign id_in_use[e]   = tbl_valid_q[e] && (tbl_id_q[e] == winner_id);
    assign line_in_use[e] = tbl_valid_q[e] && (tbl_line_q[e] == winner_line);
  end

  for (genvar l = 0; l < NumLocal; l++) begin : gen_chk_bank
    localparam int unsigned GlobalBank = (unsigned'(l) << PortSelW) | MemIdx;
    `AXL_ASSERT(a_wb_bank, wb_valid_i[l] |-> 32'(wb_i[l].bank) == GlobalBank)
    `AXL_ASSERT(a_wb_index, wb_valid_i[l] |-> 32'(wb_i[l].wb) < NumWbOut)
    `AXL_ASSERT_HANDSHAKE(a_wb_stable, wb_valid_i[l], wb_ready_o[l], wb_i[l])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_w
    if (!rst_ni) begin
      chk_w_beats_q <= '0;
    end else if (w_valid_o && w_ready_i) begin
      chk_w_beats_q <= w_last_o ? '0 : chk_w_beats_q + BeatOne;
    end
  end

  // Write IDs are unique while outstanding.
  `AXL_ASSERT_NEVER(a_id_unique, accept && (|id_in_use))
  // The write-back buffer hands over a line only after the previous write-back of that line
  // has been acknowledged: write-backs of one line never overlap on the port (AXI does not
  // order writes of different IDs).
  `AXL_ASSERT_NEVER(a_line_unique, accept && (|line_in_use))
  `AXL_ASSERT_ONEHOT0(a_alloc_onehot, tbl_alloc)
  `AXL_ASSERT_NEVER(a_alloc_busy, |(tbl_alloc & tbl_valid_q))
  // Every B answers exactly one outstanding write-back, of a bank this port serves.
  `AXL_ASSERT(a_b_matches, b_valid_q |-> $onehot(tbl_retire))
  logic bid_legal;
  assign bid_legal = (32'(b_q.id[MemIdW-1:axl_mem_pkg::IdBankLsb]) < NumLocal)
      && (32'(b_q.id[axl_mem_pkg::IdBankLsb-1:0]) < NumWbOut);
  `AXL_ASSERT(a_bid_range, b_valid_q |-> bid_legal)
  `AXL_ASSERT_NEVER(a_bresp_exokay, b_valid_q && (b_q.resp == AXL_RESP_EXOKAY))
  // WLAST on the last beat of every line burst and on no other beat.
  `AXL_ASSERT(a_wlast, w_valid_o |-> (w_last_o == (chk_w_beats_q == LastBeat)))
  logic aw_legal;
  assign aw_legal = (aw_o.burst == AXL_BURST_INCR) && (aw_o.len == BurstLen)
      && (aw_o.size == BurstSize) && (aw_o.addr[OffW-1:0] == '0) && !aw_o.lock
      && (aw_o.atop == '0);
  `AXL_ASSERT(a_aw_burst, aw_valid_o |-> aw_legal)
  `AXL_ASSERT_HANDSHAKE(a_aw_stable, aw_valid_o, aw_ready_i, aw_o)
  `AXL_ASSERT_HANDSHAKE(a_w_stable, w_valid_o, w_ready_i, {w_data_o, w_strb_o, w_poison_o, w_last_o
                        })
  `AXL_ASSERT(a_buf_count, 32'(buf_count_q) <= BufLines)
  // The RAM's read port holds the head line whenever a beat is taken from it: the last read
  // was of the head's word, at least one cycle ago.
  logic               chk_rd_valid_q;  // a read has been issued since reset
  logic [BufPtrW-1:0] chk_rd_line_q;  // word of the last read
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_rd
    if (!rst_ni) begin
      chk_rd_valid_q <= 1'b0;
      chk_rd_line_q  <= '0;
    end else if (buf_re) begin
      chk_rd_valid_q <= 1'b1;
      chk_rd_line_q  <= buf_rd_ptr_d;
    end
  end
  logic chk_head_on_port;  // the read port holds the head's word
  assign chk_head_on_port = chk_rd_valid_q && !rd_head_q && (chk_rd_line_q == buf_rd_ptr_q);
  `AXL_ASSERT(a_buf_head_read, buf_valid && !beat_from_first |-> chk_head_on_port)
  `AXL_ASSERT_NEVER(a_buf_rw_distinct, accept && buf_re && (buf_wr_ptr_q == buf_rd_ptr_d))
  `AXL_ASSERT_NEVER(a_buf_first_late, rd_head_q && !(head_first_q && (w_beat_q == '0)))
  `AXL_ASSERT_KNOWN(a_known_ctrl, {wb_ready_o, wb_ack_valid_o, aw_valid_o, w_valid_o, b_ready_o})
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
