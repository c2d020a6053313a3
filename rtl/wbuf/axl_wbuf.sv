// Eviction and write-back buffer of one bank: NumWb data entries, NumOut = cfg_wb_out(Cfg)
// acknowledgement records. A push (dirty victim with all strobes, non-allocating write, pending
// bytes of a failed refill, or a clean's line) takes the lowest free data entry for {line, data,
// strb, poison} and the lowest free record for {line, dep, rsp, tag, op}; push_poison_i marks
// uncorrectable words; `dep` holds every record of the same line not yet acknowledged.
// Hand-over in push order: a FIFO of {record, entry} feeds an output stage, which reads its data
// entry when it takes the FIFO head (data in axl_ram_2p, on macros with ASAP7 on every
// configuration) and waits until its `dep` records are acknowledged, so
// two write-backs of one line never overlap downstream. wb_o.wb is the record (downstream AWID).
// The data entry is freed the cycle after the wb handshake; the record by wb_ack_valid_i, except
// a clean's record, kept with the acknowledgement's response until the bank issues the clean's
// response (mrsp_valid_o / mrsp_take_i, lowest record first). A SYNC (sync_i, one at a time)
// waits for every record not yet acknowledged, then owes its response (after those of cleans).
// Lookups (lk_line_i at S2, registered for S3): lk_match_o, data entries of the line not handed
// over (nor handed in the S2 cycle); lk_busy_o, a record of the line not acknowledged. pend_o,
// handover_o: per data entry (the MSHR's refill hold). free_cnt_o: pushes that find an entry and
// a record. Handshakes: push is a strobe (reserved through free_cnt_o); wb_valid_o / wb_ready_i
// valid/ready; wb_ack_valid_i always accepted. Latency: push to wb_valid_o one cycle, then one
// hand-over per cycle; an SLVERR or DECERR acknowledgement gives an error record a cycle later.
`include "axl_assert.svh"

module axl_wbuf #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned BankIdx = 0,  // bank index, returned in wb_o.bank
    localparam int unsigned NumWb = Cfg.NumWb,
    localparam int unsigned CntW = $clog2(NumWb + 1)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Push (bank S5)
    input logic push_i,  // store push_data_i
    input axl_bank_pkg::axl_bk_wb_push_t push_data_i,  // line, data, strobes
    input logic [axl_pkg::WordsPerLine-1:0] push_poison_i,  // uncorrectable words of the data
    output logic [CntW-1:0] free_cnt_o,  // pushes that find a data entry and a record
    // Lookup (bank S2, result at S3)
    input logic [axl_pkg::LineAddrW-1:0] lk_line_i,  // line of the operation in S2
    output logic [axl_pkg::MaxWb-1:0] lk_match_o,  // data entries of the line not handed
    output logic [axl_pkg::MaxWb-1:0] pend_o,  // data entries holding a line not yet handed
    output logic [axl_pkg::MaxWb-1:0] handover_o,  // data entry handed over this cycle
    output logic lk_busy_o,  // a record of the line is not yet acknowledged (S3)
    // SYNC barrier (bank S5)
    input logic sync_i,  // a SYNC: answer once every record valid now is acknowledged
    input logic [axl_pkg::ReqTagW-1:0] sync_tag_i,  // its tag
    output logic sync_busy_o,  // a SYNC is pending
    // Memory side
    output logic wb_valid_o,  // write-back request
    input logic wb_ready_i,  // manager takes it
    output axl_pkg::axl_wb_req_t wb_o,  // line, record index, data, strobes
    input logic wb_ack_valid_i,  // write acknowledged downstream
    input axl_pkg::axl_wb_ack_t wb_ack_i,  // record and response
    // Maintenance responses (bank S1)
    output logic mrsp_valid_o,  // an acknowledged clean waits for its response
    output axl_bank_pkg::axl_bk_mrsp_t mrsp_o,  // its tag and operation
    input logic mrsp_take_i,  // the response is issued; the record is freed
    // Status and errors
    output logic empty_o,  // no record valid, no SYNC pending
    output logic free_evt_o,  // a data entry or a record was freed
    output logic err_valid_o,  // error record
    output axl_pkg::axl_err_rec_t err_o  // AXL_ERR_MEM_WRITE
);

  import axl_pkg::*;

  localparam int unsigned NumOut = cfg_wb_out(Cfg);  // acknowledgement records
  localparam int unsigned SlotW = idx_w(NumWb);  // data entry index width
  localparam int unsigned RecW = idx_w(NumOut);  // record index width
  localparam int unsigned RecCntW = $clog2(NumOut + 1);
  // Data entry {poison, strb, data}: 584 bits.
  localparam int unsigned EntryW = LineBits + LineBytes + WordsPerLine;

  typedef struct packed {
    logic [RecW-1:0]  rec;
    logic [SlotW-1:0] slot;
  } ord_t;

  // Record payload, loaded at the push.
  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [ReqTagW-1:0]   tag;   // clean's request tag
    axl_op_e              op;    // clean's operation
  } rec_pay_t;

  // Data entry payload.
  typedef struct packed {
    logic [WordsPerLine-1:0] poison;  // words sent poisoned (wb_o.poison)
    logic [LineBytes-1:0]    strb;
    logic [LineBits-1:0]     data;
  } entry_t;

  // Acknowledgement records
  logic [NumOut-1:0] valid_q, valid_d;  // pushed, not yet freed
  logic [NumOut-1:0] handed_q, handed_d;  // handed to the manager
  logic [NumOut-1:0][NumOut-1:0] dep_q, dep_d;  // dep_q[e][j]: e waits for j's acknowledgement
  logic [NumOut-1:0] rsp_q, rsp_d;  // record of a clean, answered after its acknowledgement
  logic [NumOut-1:0] acked_q, acked_d;  // acknowledged, the clean's response not yet issued
  rec_pay_t [NumOut-1:0] rec_q;  // line, tag and operation
  rec_pay_t rec_in;
  axl_resp_e [NumOut-1:0] resp_q;  // acknowledgement response of a clean's record
  // Data entries
  logic [NumWb-1:0] slot_valid_q, slot_valid_d;  // taken: push to the cycle after hand-over
  logic [NumWb-1:0] slot_handed_q;  // handed over in the previous cycle, freed now
  logic [NumWb-1:0][LineAddrW-1:0] slot_line_q;
  entry_t entry_in;  // data entry written by a push
  entry_t out_entry;  // data entry of the output stage
  // Lookup results
  logic [MaxWb-1:0] lk_match_q, lk_match_d;
  logic lk_busy_q, lk_busy_d;
  // SYNC
  logic sync_q, sync_d;  // a SYNC is pending
  logic [NumOut-1:0] sync_mask_q, sync_mask_d;  // records it waits for
  logic [ReqTagW-1:0] sync_tag_q;
  axl_resp_e sync_resp_q, sync_resp_d;  // first error among their acknowledgements
  logic sync_take;  // its response is issued

  logic [RecW-1:0] push_idx;  // record taken by a push
  logic rec_free;  // a record is free
  logic [SlotW-1:0] push_slot;  // data entry taken by a push
  logic slot_free;  // a data entry is free
  logic [NumOut-1:0] push_onehot;
  logic [NumWb-1:0] push_slot_onehot;
  logic [NumOut-1:0] push_dep;
  logic [NumOut-1:0] ack_onehot;
  logic [NumOut-1:0] hand_onehot;  // record handed over
  logic [NumWb-1:0] hand_slot_onehot;  // data entry handed over
  logic [NumOut-1:0] take_onehot;  // clean's response issued
  logic [NumOut-1:0] free_onehot;  // record freed
  logic [RecW-1:0] mrsp_idx;  // lowest acknowledged clean
  logic mrsp_clean;  // an acknowledged clean waits

  ord_t ord_in;
  ord_t ord_head;
  logic [$bits(ord_t)-1:0] ord_head_bits;
  logic ord_valid;  // order FIFO head
  logic ord_in_ready;
  logic ord_pop;  // the FIFO head moves into the output stage
  logic out_byp;  // a push moves straight into the output stage (the FIFO is empty)
  logic out_valid_q;  // output stage holds the next write-back
  ord_t out_q;  // its record and data entry
  logic send;
  logic [RecW-1:0] ack_idx;  // record named by the acknowledgement
  logic [$clog2(NumWb+1)-1:0] ord_count;  // pushes waiting for hand-over

  // ---------------------------------------------------------------------------------------------
  // Push: lowest free record and lowest free data entry
  // ---------------------------------------------------------------------------------------------
  axl_prio_enc #(
      .N(NumOut)
  ) u_rec_enc (
      .in_i   (~valid_q),
      .idx_o  (push_idx),
      .valid_o(rec_free)
  );

  axl_prio_enc #(
      .N(NumWb)
  ) u_slot_enc (
      .in_i   (~slot_valid_q),
      .idx_o  (push_slot),
      .valid_o(slot_free)
  );

  always_comb begin : p_push_dep
    for (int unsigned j = 0; j < NumOut; j++) begin
      push_onehot[j] = push_i && (push_idx == RecW'(j));
      // An acknowledged record that only waits for its clean's response is no dependency.
      push_dep[j] = valid_q[j] && !acked_q[j] && !ack_onehot[j] &&
          (rec_q[j].line == push_data_i.line);
    end
    for (int unsigned s = 0; s < NumWb; s++) begin
      push_slot_onehot[s] = push_i && (push_slot == SlotW'(s));
    end
  end

  // Order of hand-over: {record, data entry} in push order. At most NumWb pushes wait, one per
  // data entry.
  assign ord_in.rec  = push_idx;
  assign ord_in.slot = push_slot;

  axl_fifo #(
      .Width      ($bits(ord_t)),
      .Depth      (NumWb),
      .FallThrough(1'b0)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .flush_i    (1'b0),
      .in_valid_i (push_i && !out_byp),
      .in_ready_o (ord_in_ready),
      .in_data_i  (ord_in),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord_head_bits),
      .count_o    (ord_count)
  );

  assign ord_head = ord_t'(ord_head_bits);

  // ---------------------------------------------------------------------------------------------
  // Hand-over and acknowledgement
  // ---------------------------------------------------------------------------------------------
  assign ack_idx = wb_ack_i.wb[RecW-1:0];
  assign wb_valid_o = out_valid_q && ((dep_q[out_q.rec] & valid_q) == '0);
  assign send = wb_valid_o && wb_ready_i;
  // The output stage takes the FIFO head when it is empty or hands over in this cycle, so a
  // stream of write-backs leaves at one per cycle; with the FIFO empty a push enters it directly
  // (push order is kept: nothing older waits in the FIFO), handed over in the next cycle.
  assign ord_pop = ord_valid && (!out_valid_q || send);
  assign out_byp = push_i && !ord_valid && (!out_valid_q || send);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_out_ctrl
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (ord_pop || out_byp) begin
      out_valid_q <= 1'b1;
    end else if (send) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : p_out_data
    if (ord_pop || out_byp) begin
      out_q <= out_byp ? ord_in : ord_head;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Data entries. A push writes its entry into the RAM; the entry of the output stage is read
  // when the FIFO head moves in (a push that enters directly is held in a bypass register, since
  // the RAM returns it two cycles after the push). The entry is not
  // written again before it is freed, the cycle after its hand-over, and the RAM is read only at
  // a move, so wb_o holds while the output stage waits.
  // ---------------------------------------------------------------------------------------------
  assign entry_in.poison = push_poison_i;
  assign entry_in.strb   = push_data_i.strb;
  assign entry_in.data   = push_data_i.data;

  logic [EntryW-1:0] rdata;
  entry_t byp_q;  // entry of a push that bypassed the FIFO: the RAM holds it one cycle later
  logic byp_sel_q;  // the output stage holds that push: wb_o from byp_q

  // The data entries are RAM words on every configuration. FlopMaxBits 0: the array goes onto
  // the platform's macros with AXL_ASAP7 (13 columns of fakeregfile_32x46 for 584 bits, one
  // row up to 32 entries); in simulation it is the wrapper's flop model.
  axl_ram_2p #(
      .Width      (EntryW),
      .Depth      (NumWb),
      .FlopMaxBits(0)
  ) u_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .we_i       (push_i),
      .waddr_i    (push_slot),
      .wdata_i    (entry_in),
      .re_i       (ord_pop),
      .raddr_i    (ord_head.slot),
      .rdata_o    (rdata)
  );

  axl_cg_reg #(
      .Width(EntryW)
  ) u_byp (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (out_byp),
      .d_i        (entry_in),
      .q_o        (byp_q)
  );

  // The select is control state: reset, so that wb_o never comes from a bypass register that
  // no push loaded.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_byp_sel
    if (!rst_ni) begin
      byp_sel_q <= 1'b0;
    end else if (ord_pop || out_byp) begin
      byp_sel_q <= out_byp;
    end
  end

  assign out_entry = byp_sel_q ? byp_q : entry_t'(rdata);

  always_comb begin : p_wb_out
    wb_o              = '0;
    wb_o.line         = slot_line_q[out_q.slot];
    wb_o.bank         = BankW'(BankIdx);
    wb_o.wb           = '0;
    wb_o.wb[RecW-1:0] = out_q.rec;
    wb_o.data         = out_entry.data;
    wb_o.strb         = out_entry.strb;
    wb_o.poison       = out_entry.poison;
  end

  always_comb begin : p_events
    for (int unsigned j = 0; j < NumOut; j++) begin
      hand_onehot[j] = send && (out_q.rec == RecW'(j));
      ack_onehot[j]  = wb_ack_valid_i && (wb_ack_i.wb == WbIdxW'(j));
      take_onehot[j] = mrsp_take_i && mrsp_clean && (mrsp_idx == RecW'(j));
    end
    for (int unsigned s = 0; s < NumWb; s++) begin
      hand_slot_onehot[s] = send && (out_q.slot == SlotW'(s));
    end
    free_onehot = (ack_onehot & ~rsp_q) | take_onehot;
  end

  always_comb begin : p_state_next
    valid_d  = (valid_q & ~free_onehot) | push_onehot;
    handed_d = (handed_q | hand_onehot) & ~push_onehot;
    acked_d  = (acked_q | (ack_onehot & rsp_q)) & ~take_onehot;
    rsp_d    = rsp_q;
    for (int unsigned e = 0; e < NumOut; e++) begin
      dep_d[e] = dep_q[e] & ~ack_onehot;
      if (push_onehot[e]) begin
        dep_d[e] = push_dep;
        rsp_d[e] = push_data_i.rsp;
      end
    end
  end

  // A data entry stays taken in the cycle after its hand-over, so that it cannot hold a new
  // line before the bank's S4 has seen the hand-over: an S3 match vector then never names an
  // entry that was handed over and taken again (the MSHR's wb_wait stays exact).
  assign slot_valid_d = (slot_valid_q & ~slot_handed_q) | push_slot_onehot;

  // Data entries of the looked-up line not handed over at the end of this cycle; records of the
  // line not acknowledged at the end of this cycle.
  always_comb begin : p_lookup
    lk_match_d = '0;
    lk_busy_d  = 1'b0;
    for (int unsigned s = 0; s < NumWb; s++) begin
      lk_match_d[s] = slot_valid_q[s] && !slot_handed_q[s] && !hand_slot_onehot[s] &&
          (slot_line_q[s] == lk_line_i);
    end
    for (int unsigned j = 0; j < NumOut; j++) begin
      if (valid_q[j] && !acked_q[j] && !ack_onehot[j] && (rec_q[j].line == lk_line_i)) begin
        lk_busy_d = 1'b1;
      end
    end
  end

  // SYNC: the records valid and not acknowledged when it arrives (an acknowledged clean waiting
  // for its response is in memory already).
  always_comb begin : p_sync_next
    sync_d      = (sync_q && !sync_take) || sync_i;
    sync_mask_d = sync_mask_q & ~ack_onehot;
    sync_resp_d = sync_resp_q;
    if (sync_q && wb_ack_valid_i && sync_mask_q[ack_idx] && (sync_resp_q == AXL_RESP_OKAY) &&
        (wb_ack_i.resp != AXL_RESP_EXOKAY)) begin
      sync_resp_d = wb_ack_i.resp;
    end
    if (sync_i) begin
      sync_mask_d = valid_q & ~acked_q & ~ack_onehot;
      sync_resp_d = AXL_RESP_OKAY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sync
    if (!rst_ni) begin
      sync_q      <= 1'b0;
      sync_mask_q <= '0;
      sync_resp_q <= AXL_RESP_OKAY;
    end else begin
      sync_q      <= sync_d;
      sync_mask_q <= sync_mask_d;
      sync_resp_q <= sync_resp_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_sync_tag
    if (sync_i) sync_tag_q <= sync_tag_i;
  end

  assign sync_busy_o = sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q       <= '0;
      handed_q      <= '0;
      acked_q       <= '0;
      rsp_q         <= '0;
      dep_q         <= '0;
      slot_valid_q  <= '0;
      slot_handed_q <= '0;
      lk_match_q    <= '0;
      lk_busy_q     <= 1'b0;
    end else begin
      valid_q       <= valid_d;
      handed_q      <= handed_d;
      acked_q       <= acked_d;
      rsp_q         <= rsp_d;
      dep_q         <= dep_d;
      slot_valid_q  <= slot_valid_d;
      slot_handed_q <= hand_slot_onehot;
      lk_match_q    <= lk_match_d;
      lk_busy_q     <= lk_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_ack_resp
    for (int unsigned e = 0; e < NumOut; e++) begin
      if (ack_onehot[e]) resp_q[e] <= wb_ack_i.resp;
    end
  end

  assign rec_in.line = push_data_i.line;
  assign rec_in.tag  = push_data_i.tag;
  assign rec_in.op   = push_data_i.op;

  for (genvar e = 0; e < NumOut; e++) begin : gen_rec
    axl_cg_reg #(
        .Width($bits(rec_pay_t))
    ) u_rec (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (push_onehot[e]),
        .d_i        (rec_in),
        .q_o        (rec_q[e])
    );
  end

  // Line of each data entry (the lookup compares all of them).
  for (genvar s = 0; s < NumWb; s++) begin : gen_slot_line
    axl_cg_reg #(
        .Width(LineAddrW)
    ) u_line (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (push_slot_onehot[s]),
        .d_i        (push_data_i.line),
        .q_o        (slot_line_q[s])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Maintenance responses: the lowest acknowledged clean
  // ---------------------------------------------------------------------------------------------
  axl_prio_enc #(
      .N(NumOut)
  ) u_mrsp_enc (
      .in_i   (acked_q),
      .idx_o  (mrsp_idx),
      .valid_o(mrsp_clean)
  );

  // A SYNC whose records are all acknowledged is answered after the cleans.
  assign mrsp_valid_o = mrsp_clean || (sync_q && (sync_mask_q == '0));
  assign sync_take = mrsp_take_i && !mrsp_clean;

  always_comb begin : p_mrsp_out
    mrsp_o      = '0;
    mrsp_o.tag  = rec_q[mrsp_idx].tag;
    mrsp_o.op   = rec_q[mrsp_idx].op;
    mrsp_o.resp = resp_q[mrsp_idx];
    if (!mrsp_clean) begin
      mrsp_o.tag  = sync_tag_q;
      mrsp_o.op   = AXL_OP_SYNC;
      mrsp_o.resp = sync_resp_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  logic [CntW-1:0] slot_free_cnt;
  logic [RecCntW-1:0] rec_free_cnt;

  always_comb begin : p_free_cnt
    slot_free_cnt = '0;
    rec_free_cnt  = '0;
    for (int unsigned s = 0; s < NumWb; s++) begin
      slot_free_cnt = slot_free_cnt + CntW'(!slot_valid_q[s]);
    end
    for (int unsigned j = 0; j < NumOut; j++) begin
      rec_free_cnt = rec_free_cnt + RecCntW'(!valid_q[j]);
    end
    // NumOut >= NumWb, so the smaller count fits in CntW bits.
    free_cnt_o = (32'(rec_free_cnt) < 32'(slot_free_cnt)) ? CntW'(rec_free_cnt) : slot_free_cnt;
  end

  always_comb begin : p_vec_out
    pend_o                = '0;
    handover_o            = '0;
    pend_o[NumWb-1:0]     = slot_valid_q & ~slot_handed_q;
    handover_o[NumWb-1:0] = hand_slot_onehot;
  end

  assign lk_match_o = lk_match_q;
  assign lk_busy_o = lk_busy_q;
  assign empty_o = (valid_q == '0) && !sync_q;
  assign free_evt_o = (|free_onehot) || (|slot_handed_q) || sync_take;

  // ---------------------------------------------------------------------------------------------
  // Error record of a failed write-back (registered)
  // ---------------------------------------------------------------------------------------------
  logic         err_valid_q;
  axl_err_rec_t err_q;
  logic         ack_err;

  assign ack_err = wb_ack_valid_i && (wb_ack_i.resp != AXL_RESP_OKAY) &&
      (wb_ack_i.resp != AXL_RESP_EXOKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_err_ctrl
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= ack_err;
    end
  end

  always_ff @(posedge clk_i) begin : p_err_data
    if (ack_err) begin
      err_q          <= '0;
      err_q.kind     <= AXL_ERR_MEM_WRITE;
      err_q.bank     <= BankW'(BankIdx);
      err_q.line     <= rec_q[ack_idx].line;
      err_q.syndrome <= 8'(wb_ack_i.resp);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_numwb, (NumWb >= 2) && (NumWb <= MaxWb), "NumWb: 2 to 8")
  `AXL_ELAB_CHECK(gen_chk_numout, (NumOut >= NumWb) && (NumOut <= MaxWbOut),
                  "write-backs outstanding: NumWb to MaxWbOut")
  `AXL_ELAB_CHECK(gen_chk_idx, RecW <= WbIdxW, "record index exceeds its field")
  `AXL_ASSERT_NEVER(a_push_full, push_i && !(rec_free && slot_free))
  `AXL_ASSERT_NEVER(a_order_full, push_i && !out_byp && !ord_in_ready)
  `AXL_ASSERT_NEVER(a_pop_and_bypass, ord_pop && out_byp)
  // An acknowledgement names a handed record that has not been acknowledged yet.
`ifndef AXL_ASSERT_OFF
  logic ack_ok;
  assign ack_ok = (32'(wb_ack_i.wb) < NumOut) && valid_q[ack_idx] && handed_q[ack_idx] &&
      !acked_q[ack_idx];
`endif
  `AXL_ASSERT(a_ack_handed, wb_ack_valid_i |-> ack_ok)
  // A clean's response waits only in a record that holds a clean and was acknowledged.
  `AXL_ASSERT(a_acked_entry, (acked_q & ~(valid_q & handed_q & rsp_q)) == '0)
  `AXL_ASSERT(a_take_acked, mrsp_take_i |-> mrsp_valid_o)
  `AXL_ASSERT_NEVER(a_sync_two, sync_i && sync_q)
  // A SYNC waits only for records that are still valid and not acknowledged.
  `AXL_ASSERT(a_sync_mask, (sync_mask_q & ~(valid_q & ~acked_q)) == '0)
  // Every record not handed over has its data entry, and only those hold one; each waits in the
  // order FIFO or in the output stage.
  `AXL_ASSERT(a_order_count, $countones(valid_q & ~handed_q) == int'(ord_count) + int'(out_valid_q))
  `AXL_ASSERT(a_slot_count, $countones(slot_valid_q & ~slot_handed_q)
              == int'(ord_count) + int'(out_valid_q))
`ifndef AXL_ASSERT_OFF
  logic head_ok;
  logic out_ok;
  assign head_ok = valid_q[ord_head.rec] && !handed_q[ord_head.rec] &&
      slot_valid_q[ord_head.slot] && !slot_handed_q[ord_head.slot];
  assign out_ok = valid_q[out_q.rec] && !handed_q[out_q.rec] && slot_valid_q[out_q.slot] &&
      !slot_handed_q[out_q.slot];
`endif
  `AXL_ASSERT(a_head_valid, ord_valid |-> head_ok)
  `AXL_ASSERT(a_out_valid, out_valid_q |-> out_ok)
  // A push never writes the data entry of the output stage (it is taken until its hand-over).
  `AXL_ASSERT_NEVER(a_out_entry_kept, push_i && out_valid_q && (push_slot == out_q.slot))
  `AXL_ASSERT_HANDSHAKE(a_wb_stable, wb_valid_o, wb_ready_i, wb_o)
  // Poison travels only with whole lines (victims and cleaned lines).
  `AXL_ASSERT(a_poison_whole_line, wb_valid_o && (wb_o.poison != '0) |-> (wb_o.strb == '1))
  `AXL_ASSERT(a_free_bound, 32'(free_cnt_o) <= NumWb)
  `AXL_ASSERT_KNOWN(a_known, {wb_valid_o, err_valid_o, free_cnt_o, mrsp_valid_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
