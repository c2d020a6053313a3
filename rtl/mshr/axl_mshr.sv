// MSHR file of one bank: NumMshr misses in flight, each with up to MshrTargets secondary read
// targets and the write bytes merged while the line is missing.
//
// Lookup (bank S2, registered for S3): the line against every valid entry in parallel, and the
// ways reserved by entries of the same set. Status of one entry by index (S3, combinational).
// Allocation, target merge and write merge at S4 (strobes; the bank reserves a free entry at S3).
// Install at S4: the entry is read by index (inst_idx_i) and released with inst_release_i; its
// line comes from the line buffer RAMs, read in the cycle before (rd_s3_i, or the CRIT offered).
// Refill: an entry that needs one, has not sent it and waits for no write-back of its line
// requests; a round-robin arbiter loads the refill output register (valid/ready) with the line,
// the entry and the AxQOS and AxPROT of the allocating request. An entry that
// needs no refill (full-line write) requests an install instead (inst_req_*, taken at S1).
// Refill beats (beat_*, no ready, one per cycle) are written into the entry's line buffer (bytes
// that merged writes set are read from those writes) with their poison flags, installed unless a
// full-line write was merged; the entry records the words arrived and the response so far.
// Critical beat first: an entry whose primary target is a read asks for a CRIT (crit_*, taken at
// S1) once every word in that target's need mask has arrived, from the cycle of the beat that
// completes them.
// wb_handover_i clears the write-back waits. Latency: lookup one cycle; refill request in the
// cycle after the allocation when no other entry requests, else through the arbiter; CRIT request
// in the cycle of the beat that completes the needed words.
`include "axl_assert.svh"

module axl_mshr #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned BankIdx = 0,  // bank index, returned in refill_o.bank
    localparam int unsigned NumMshr = Cfg.NumMshr,
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned CntW = $clog2(NumMshr + 1)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // Lookup (S2 -> S3)
    input logic [axl_pkg::LineAddrW-1:0] lk_line_i,  // line of the op in S2
    output logic [NumMshr-1:0] lk_hit_o,  // entry of the line (S3)
    output logic [Ways-1:0] lk_resv_o,  // ways reserved in the set
    // Entry status (S3)
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::MshrIdxW-1:0] st_idx_i,  // entry asked about
    /* verilator lint_on UNUSEDSIGNAL */
    output logic st_tgt_full_o,  // no free target
    output logic st_has_read_o,  // holds a read target
    output logic st_pf_o,  // opened by a prefetch
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::MshrIdxW-1:0] pend_idx_i,  // entry of a FILL in S3
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pend_o,  // that entry holds pending write bytes
    output logic [axl_pkg::WayW-1:0] pend_way_o,  // that entry's reserved way
    output logic [CntW-1:0] free_cnt_o,  // free entries
    // Allocation (S4)
    input logic alloc_i,  // allocate an entry
    input logic [axl_pkg::LineAddrW-1:0] alloc_line_i,  // line
    input logic [axl_pkg::WayW-1:0] alloc_way_i,  // reserved victim way
    input logic [axl_pkg::OffW-1:0] alloc_crit_i,  // critical byte offset
    input logic [axl_pkg::WordsPerLine-1:0] alloc_need_i,  // words the primary read needs
    input logic [axl_pkg::PartW-1:0] alloc_part_i,  // partition
    input logic [axl_pkg::QosW-1:0] alloc_qos_i,  // AxQOS of the request, for its refill
    input logic [2:0] alloc_prot_i,  // AxPROT of the request, for its refill
    input logic alloc_pf_i,  // opened by a prefetch
    input logic alloc_refill_i,  // needs a refill
    input logic [axl_pkg::MaxWb-1:0] alloc_wb_wait_i,  // write-backs to wait for
    input logic alloc_tgt_valid_i,  // primary target present
    input axl_bank_pkg::axl_bk_tgt_t alloc_tgt_i,  // primary target
    input logic [axl_pkg::LineBits-1:0] alloc_wdata_i,  // write data (write miss)
    input logic [axl_pkg::LineBytes-1:0] alloc_wstrb_i,  // write strobes, or zero
    input logic alloc_full_i,  // a full-line write (every strobe of the request)
    // Merge (S4)
    input logic mrg_rd_i,  // add a read target
    input logic mrg_wr_i,  // merge write bytes
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::MshrIdxW-1:0] mrg_idx_i,  // entry
    /* verilator lint_on UNUSEDSIGNAL */
    input axl_bank_pkg::axl_bk_tgt_t mrg_tgt_i,  // read target
    input logic [axl_pkg::LineBits-1:0] mrg_wdata_i,  // write data
    input logic [axl_pkg::LineBytes-1:0] mrg_wstrb_i,  // write strobes
    input logic mrg_full_i,  // the merged write is a full-line write
    // Install (S1 line read; S4 entry read and release)
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::MshrIdxW-1:0] s1_idx_i,  // FILL entering S2
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [axl_pkg::LineAddrW-1:0] s1_line_o,  // its line
    output logic inst_req_valid_o,  // entry without refill
    output logic [axl_pkg::MshrIdxW-1:0] inst_req_idx_o,  // that entry
    input logic inst_req_take_i,  // issued at S1
    // Index at record width; bits above the entry count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::MshrIdxW-1:0] inst_idx_i,  // FILL or CRIT in S4
    input logic rd_s3_i,  // a FILL or CRIT in S3 (line buffer read for S4)
    input logic [axl_pkg::MshrIdxW-1:0] rd_s3_idx_i,  // its entry
    /* verilator lint_on UNUSEDSIGNAL */
    input logic inst_release_i,  // release it
    output logic [axl_pkg::LineAddrW-1:0] inst_line_o,  // line
    output logic [axl_pkg::WayW-1:0] inst_way_o,  // reserved way
    output logic [axl_pkg::PartW-1:0] inst_part_o,  // partition
    output logic inst_pf_o,  // opened by a prefetch
    output logic [axl_pkg::LineBits-1:0] inst_pdata_o,  // line buffer: beats and write bytes
    output logic [axl_pkg::LineBytes-1:0] inst_pmask_o,  // pending write mask
    output logic [axl_pkg::WordsPerLine-1:0] inst_poison_o,  // words to install poisoned
    output logic [axl_pkg::WordsPerLine-1:0] inst_need_o,  // words the primary read needs
    output axl_pkg::axl_resp_e inst_rresp_o,  // response of the beats arrived
    output logic inst_crit_o,  // the primary read was answered by a CRIT
    output axl_bank_pkg::axl_bk_tgt_t [axl_bank_pkg::MaxTgt-1:0] inst_tgt_o,  // targets
    output logic [axl_bank_pkg::TgtCntW-1:0] inst_tgt_cnt_o,  // number of targets
    // Write-back hand-over
    input logic [axl_pkg::MaxWb-1:0] wb_handover_i,  // entry handed this cycle
    // Refill beats (no ready)
    input logic beat_valid_i,  // a beat of an outstanding refill
    input axl_pkg::axl_fill_beat_t beat_i,  // the beat
    // Critical-beat response of a primary read
    output logic crit_valid_o,  // an entry's needed words have all arrived
    output logic [axl_pkg::MshrIdxW-1:0] crit_idx_o,  // that entry
    input logic crit_take_i,  // issued at S1
    output logic [NumMshr-1:0] crit_pend_o,  // entries whose CRIT is still owed
    // Refill
    output logic refill_valid_o,  // refill request
    input logic refill_ready_i,  // taken by the manager
    output axl_pkg::axl_refill_req_t refill_o,  // line and entry
    // Status
    output logic [NumMshr-1:0] valid_o,  // entries in use
    output logic [NumMshr-1:0] sent_o  // refill handed over
);

  import axl_pkg::*;
  import axl_bank_pkg::*;

  localparam int unsigned IdxW = idx_w(NumMshr);
  localparam int unsigned WayWc = cfg_way_w(Cfg);
  localparam int unsigned SetW = cfg_set_w(Cfg);
  localparam int unsigned SetLo = cfg_bank_sel_w(Cfg);
  localparam logic [TgtCntW-1:0] TgtOne = 1;
  localparam int unsigned Beats = cfg_mem_beats(Cfg);  // refill beats per line
  localparam int unsigned BeatWords = Cfg.MemDataW / 64;  // 64-bit words per beat
  localparam int unsigned BeatBytes = Cfg.MemDataW / 8;  // bytes per beat
  localparam int unsigned BeatWordLog = $clog2(BeatWords);
  localparam int unsigned BeatByteLog = $clog2(BeatBytes);
  localparam int unsigned BeatIdxW = $clog2(Beats);  // beat position bits used

  // Entry index at record width.
  function automatic logic [MshrIdxW-1:0] rec_idx(logic [IdxW-1:0] i);
    logic [MshrIdxW-1:0] r;
    r = '0;
    r[IdxW-1:0] = i;
    return r;
  endfunction

  logic [NumMshr-1:0] valid_q, valid_d;
  logic [NumMshr-1:0] sent_q, sent_d;
  logic [NumMshr-1:0] refill_q;  // needs a refill
  logic [NumMshr-1:0] inst_q, inst_d;  // install issued (entries without refill)
  logic [NumMshr-1:0][MaxWb-1:0] wait_q, wait_d;
  logic [NumMshr-1:0][TgtCntW-1:0] cnt_q, cnt_d;
  logic [NumMshr-1:0] has_rd_q, has_rd_d;
  // Entry fields loaded at the allocation, one clock-gated group per entry.
  typedef struct packed {
    logic [LineAddrW-1:0]    line;
    logic [WayW-1:0]         way;
    logic [OffW-1:0]         crit;
    logic [PartW-1:0]        part;
    logic [WordsPerLine-1:0] need;  // words the primary read needs
    logic                    pf;
    logic [QosW-1:0]         qos;
    logic [2:0]              prot;
  } entry_t;

  entry_t [NumMshr-1:0]                   ent_q;
  entry_t                                 ent_in;
  logic   [NumMshr-1:0][   LineAddrW-1:0] line_q;
  logic   [NumMshr-1:0][        WayW-1:0] way_q;
  logic   [NumMshr-1:0][        OffW-1:0] crit_q;
  logic   [NumMshr-1:0][       PartW-1:0] part_q;
  logic   [NumMshr-1:0][WordsPerLine-1:0] need_q;  // words the primary read needs
  logic [NumMshr-1:0][WordsPerLine-1:0] arr_q, arr_d;  // words arrived
  logic [NumMshr-1:0][WordsPerLine-1:0] ppoison_q;  // words arrived poisoned
  axl_resp_e [NumMshr-1:0] rresp_q, rresp_d;  // response of the beats so far
  logic [NumMshr-1:0] crit_want_q;  // primary target is a read
  logic [NumMshr-1:0] crit_sent_q, crit_sent_d;  // its CRIT was issued
  logic        [NumMshr-1:0]                beat_oh;  // entry of the refill beat
  logic        [NumMshr-1:0]                crit_oh;  // entry of the CRIT taken at S1
  logic        [NumMshr-1:0]                pf_q;
  logic        [NumMshr-1:0][     QosW-1:0] qos_q;
  logic        [NumMshr-1:0][          2:0] prot_q;
  logic        [NumMshr-1:0][LineBytes-1:0] pmask_q;
  logic        [NumMshr-1:0]                full_q;  // a full-line write allocated or merged
  logic        [NumMshr-1:0][   MaxTgt-1:0] tgt_we;  // target slot written this cycle
  axl_bk_tgt_t [NumMshr-1:0][   MaxTgt-1:0] tgt_q;

  logic        [   IdxW-1:0]                crit_enc_idx;  // entry offered for a CRIT
  logic        [NumMshr-1:0]                alloc_oh;
  logic        [NumMshr-1:0]                mrg_oh;
  logic        [NumMshr-1:0]                rel_oh;
  logic                                     free_any;

  // ---------------------------------------------------------------------------------------------
  // Lookup at S2, registered
  // ---------------------------------------------------------------------------------------------
  logic [NumMshr-1:0] lk_hit_d, lk_hit_q;
  logic [Ways-1:0] lk_resv_d, lk_resv_q;

  always_comb begin : p_lookup
    lk_hit_d  = '0;
    lk_resv_d = '0;
    for (int unsigned e = 0; e < NumMshr; e++) begin
      lk_hit_d[e] = valid_q[e] && !rel_oh[e] && (line_q[e] == lk_line_i);
      if (valid_q[e] && !rel_oh[e] && (line_q[e][SetLo+:SetW] == lk_line_i[SetLo+:SetW])) begin
        lk_resv_d[way_q[e][WayWc-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_lookup_q
    if (!rst_ni) begin
      lk_hit_q  <= '0;
      lk_resv_q <= '0;
    end else begin
      lk_hit_q  <= lk_hit_d;
      lk_resv_q <= lk_resv_d;
    end
  end

  assign lk_hit_o  = lk_hit_q;
  assign lk_resv_o = lk_resv_q;

  // ---------------------------------------------------------------------------------------------
  // Status and allocation index
  // ---------------------------------------------------------------------------------------------
  logic [IdxW-1:0] free_idx;
  logic [IdxW-1:0] st_idx;

  assign st_idx = st_idx_i[IdxW-1:0];
  assign st_tgt_full_o = (cnt_q[st_idx] == TgtCntW'(MaxTgt));
  assign st_has_read_o = has_rd_q[st_idx];
  assign st_pf_o = pf_q[st_idx];
  assign pend_o = (pmask_q[pend_idx_i[IdxW-1:0]] != '0);
  assign pend_way_o = way_q[pend_idx_i[IdxW-1:0]];

  axl_prio_enc #(
      .N(NumMshr)
  ) u_free_enc (
      .in_i   (~valid_q),
      .idx_o  (free_idx),
      .valid_o(free_any)
  );

  always_comb begin : p_free_cnt
    free_cnt_o = '0;
    for (int unsigned e = 0; e < NumMshr; e++) begin
      free_cnt_o = free_cnt_o + CntW'(!valid_q[e]);
    end
  end

  always_comb begin : p_onehot
    for (int unsigned e = 0; e < NumMshr; e++) begin
      alloc_oh[e] = alloc_i && (free_idx == IdxW'(e));
      mrg_oh[e]   = (mrg_rd_i || mrg_wr_i) && (mrg_idx_i[IdxW-1:0] == IdxW'(e));
      rel_oh[e]   = inst_release_i && (inst_idx_i[IdxW-1:0] == IdxW'(e));
      beat_oh[e]  = beat_valid_i && (beat_i.mshr[IdxW-1:0] == IdxW'(e));
      crit_oh[e]  = crit_take_i && (crit_idx_o[IdxW-1:0] == IdxW'(e));
    end
  end

  // Words of the line carried by the refill beat (its position in MemDataW units).
  logic [WordsPerLine-1:0] beat_words;
  always_comb begin : p_beat_words
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      beat_words[w] = (beat_i.beat == MemBeatW'(w >> BeatWordLog));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------------------------
  logic [NumMshr-1:0] refill_load;  // refill request loaded into the output register
  logic               rf_byp;  // the allocation loads the refill output register itself

  always_comb begin : p_ctrl_next
    valid_d  = (valid_q & ~rel_oh) | alloc_oh;
    sent_d   = ((sent_q | refill_load) & ~alloc_oh) | (rf_byp ? alloc_oh : '0);
    inst_d   = inst_q & ~alloc_oh;
    has_rd_d = has_rd_q;
    cnt_d    = cnt_q;
    tgt_we   = '0;
    for (int unsigned e = 0; e < NumMshr; e++) begin
      wait_d[e] = wait_q[e] & ~wb_handover_i;
      if (inst_req_take_i && (inst_req_idx_o[IdxW-1:0] == IdxW'(e))) inst_d[e] = 1'b1;
      if (alloc_oh[e]) begin
        arr_d[e]       = '0;
        rresp_d[e]     = AXL_RESP_OKAY;
        crit_sent_d[e] = 1'b0;
      end else begin
        arr_d[e]       = beat_oh[e] ? (arr_q[e] | beat_words) : arr_q[e];
        rresp_d[e]     = beat_oh[e] ? beat_i.resp : rresp_q[e];
        crit_sent_d[e] = crit_sent_q[e] || crit_oh[e];
      end
      if (alloc_oh[e]) begin
        wait_d[e]   = alloc_wb_wait_i & ~wb_handover_i;
        cnt_d[e]    = alloc_tgt_valid_i ? TgtOne : '0;
        has_rd_d[e] = alloc_tgt_valid_i && !alloc_tgt_i.is_pf;
        tgt_we[e][0] = alloc_tgt_valid_i;
      end
      if (mrg_oh[e] && mrg_rd_i) begin
        cnt_d[e] = cnt_q[e] + TgtOne;
        has_rd_d[e] = 1'b1;
        for (int unsigned t = 0; t < MaxTgt; t++) begin
          tgt_we[e][t] = (cnt_q[e] == TgtCntW'(t));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q  <= '0;
      sent_q   <= '0;
      inst_q   <= '0;
      wait_q   <= '0;
      cnt_q    <= '0;
      has_rd_q <= '0;
      refill_q <= '0;
      arr_q    <= '0;
      for (int unsigned e = 0; e < NumMshr; e++) rresp_q[e] <= AXL_RESP_OKAY;
      crit_want_q <= '0;
      crit_sent_q <= '0;
    end else begin
      arr_q    <= arr_d;
      rresp_q  <= rresp_d;
      crit_sent_q <= crit_sent_d;
      valid_q  <= valid_d;
      sent_q   <= sent_d;
      inst_q   <= inst_d;
      wait_q   <= wait_d;
      cnt_q    <= cnt_d;
      has_rd_q <= has_rd_d;
      for (int unsigned e = 0; e < NumMshr; e++) begin
        if (alloc_oh[e]) refill_q[e] <= alloc_refill_i;
        // The primary target is the allocating request: a read (not a prefetch) with a refill.
        if (alloc_oh[e]) begin
          crit_want_q[e] <= alloc_tgt_valid_i && !alloc_tgt_i.is_pf && alloc_refill_i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry payload (datapath registers, clock-gated groups)
  // ---------------------------------------------------------------------------------------------
  assign ent_in.line = alloc_line_i;
  assign ent_in.way  = alloc_way_i;
  assign ent_in.crit = alloc_crit_i;
  assign ent_in.part = alloc_part_i;
  assign ent_in.need = alloc_need_i;
  assign ent_in.pf   = alloc_pf_i;
  assign ent_in.qos  = alloc_qos_i;
  assign ent_in.prot = alloc_prot_i;

  // The target slot written by an allocation (slot 0) or a read merge (the next free slot).
  axl_bk_tgt_t tgt_in;
  assign tgt_in = alloc_i ? alloc_tgt_i : mrg_tgt_i;

  for (genvar e = 0; e < NumMshr; e++) begin : gen_entry
    axl_cg_reg #(
        .Width($bits(entry_t))
    ) u_fields (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (alloc_oh[e]),
        .d_i        (ent_in),
        .q_o        (ent_q[e])
    );

    assign line_q[e] = ent_q[e].line;
    assign way_q[e]  = ent_q[e].way;
    assign crit_q[e] = ent_q[e].crit;
    assign part_q[e] = ent_q[e].part;
    assign need_q[e] = ent_q[e].need;
    assign pf_q[e]   = ent_q[e].pf;
    assign qos_q[e]  = ent_q[e].qos;
    assign prot_q[e] = ent_q[e].prot;

    for (genvar t = 0; t < MaxTgt; t++) begin : gen_tgt
      axl_cg_reg #(
          .Width($bits(axl_bk_tgt_t))
      ) u_tgt (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .en_i       (tgt_we[e][t]),
          .d_i        (tgt_in),
          .q_o        (tgt_q[e][t])
      );
    end
  end

  // Line buffer: two RAMs of NumMshr lines with byte write enables (axl_ram_2p_be, on the
  // platform's macros with AXL_ASAP7 at any size), split by source so that an S4 write and a
  // refill beat of any two entries are written in the same cycle: the write RAM takes the S4
  // write (allocation or merge, never both in a cycle) under its strobes, the beat RAM each
  // refill beat at its position. pmask_q (flops) records the bytes written by S4; the line read
  // for S4 takes those bytes from the write RAM and the others from the beat RAM, so merged
  // bytes win over the memory's in either order. Both RAMs are read in the cycle before S4 at
  // the entry of the FILL or CRIT in S3 (rd_s3_i), or, with S3 empty, at the entry of the CRIT
  // that the MSHR offers (the one that S1 may issue straight into S4). A write of that entry in
  // the read cycle (a merge while the FILL is in S3, the beat that completes a CRIT) is not in
  // the read data (old data): one bypass register per RAM holds it for the S4 cycle.
  logic [ LineBits-1:0] s4_wdata;  // write data of the allocation or merge in S4
  logic [LineBytes-1:0] s4_wstrb;  // its strobes
  logic                 s4_we;  // the S4 write sets bytes
  logic [     IdxW-1:0] s4_widx;  // its entry
  logic [LineBytes-1:0] beat_be;  // bytes of the beat's position
  logic                 rd_en;  // line buffer read for S4
  logic [     IdxW-1:0] rd_idx;  // its entry
  logic [ LineBits-1:0] wram_rdata;  // write RAM line of the entry read
  logic [ LineBits-1:0] bram_rdata;  // beat RAM line of the entry read

  assign s4_wdata = alloc_i ? alloc_wdata_i : mrg_wdata_i;
  assign s4_wstrb = alloc_i ? alloc_wstrb_i : (mrg_wr_i ? mrg_wstrb_i : '0);
  assign s4_we    = (alloc_i || mrg_wr_i) && (s4_wstrb != '0);
  assign s4_widx  = alloc_i ? free_idx : mrg_idx_i[IdxW-1:0];
  assign rd_en    = rd_s3_i || crit_valid_o;
  assign rd_idx   = rd_s3_i ? rd_s3_idx_i[IdxW-1:0] : crit_enc_idx;

  always_comb begin : p_beat_be
    for (int unsigned by = 0; by < LineBytes; by++) begin
      beat_be[by] = (beat_i.beat == MemBeatW'(by >> BeatByteLog));
    end
  end

  axl_ram_2p_be #(
      .Width      (LineBits),
      .Depth      (NumMshr),
      .FlopMaxBits(0)
  ) u_wram (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .we_i       (s4_we),
      .waddr_i    (s4_widx),
      .wdata_i    (s4_wdata),
      .wbe_i      (s4_wstrb),
      .re_i       (rd_en),
      .raddr_i    (rd_idx),
      .rdata_o    (wram_rdata)
  );

  axl_ram_2p_be #(
      .Width      (LineBits),
      .Depth      (NumMshr),
      .FlopMaxBits(0)
  ) u_bram (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .we_i       (beat_valid_i),
      .waddr_i    (beat_i.mshr[IdxW-1:0]),
      .wdata_i    ({Beats{beat_i.data[Cfg.MemDataW-1:0]}}),
      .wbe_i      (beat_be),
      .re_i       (rd_en),
      .raddr_i    (rd_idx),
      .rdata_o    (bram_rdata)
  );

  // Bypass registers: the write of the read entry in the read cycle, for the S4 cycle.
  typedef struct packed {
    logic [LineBits-1:0]  data;
    logic [LineBytes-1:0] strb;
  } wbyp_t;

  typedef struct packed {
    logic [Cfg.MemDataW-1:0] data;
    logic [MemBeatW-1:0]     beat;
  } bbyp_t;

  logic wbyp_load;  // the S4 write hits the entry read in this cycle
  logic bbyp_load;  // the refill beat hits the entry read in this cycle
  logic wbyp_valid_q;
  logic bbyp_valid_q;
  wbyp_t wbyp_d, wbyp_q;
  bbyp_t bbyp_d, bbyp_q;

  assign wbyp_load   = rd_en && s4_we && (s4_widx == rd_idx);
  assign bbyp_load   = rd_en && beat_valid_i && (beat_i.mshr[IdxW-1:0] == rd_idx);
  assign wbyp_d.data = s4_wdata;
  assign wbyp_d.strb = s4_wstrb;
  assign bbyp_d.data = beat_i.data[Cfg.MemDataW-1:0];
  assign bbyp_d.beat = beat_i.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_byp_valid
    if (!rst_ni) begin
      wbyp_valid_q <= 1'b0;
      bbyp_valid_q <= 1'b0;
    end else if (rd_en) begin
      wbyp_valid_q <= wbyp_load;
      bbyp_valid_q <= bbyp_load;
    end
  end

  axl_cg_reg #(
      .Width($bits(wbyp_t))
  ) u_wbyp (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (wbyp_load),
      .d_i        (wbyp_d),
      .q_o        (wbyp_q)
  );

  axl_cg_reg #(
      .Width($bits(bbyp_t))
  ) u_bbyp (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (bbyp_load),
      .d_i        (bbyp_d),
      .q_o        (bbyp_q)
  );

  // The line of the entry read: per byte, a merged byte (pmask_q) from the write RAM or its
  // bypass, every other byte from the beat RAM or its bypass.
  logic [LineBytes-1:0] inst_pmask;
  logic [ LineBits-1:0] inst_pdata;

  assign inst_pmask = pmask_q[inst_idx_i[IdxW-1:0]];

  always_comb begin : p_inst_pdata
    for (int unsigned by = 0; by < LineBytes; by++) begin
      if (inst_pmask[by]) begin
        inst_pdata[8*by+:8] = (wbyp_valid_q && wbyp_q.strb[by]) ? wbyp_q.data[8*by+:8] :
                                                                  wram_rdata[8*by+:8];
      end else if (bbyp_valid_q && (bbyp_q.beat == MemBeatW'(by >> BeatByteLog))) begin
        inst_pdata[8*by+:8] = bbyp_q.data[8*(by&(BeatBytes-1))+:8];
      end else begin
        inst_pdata[8*by+:8] = bram_rdata[8*by+:8];
      end
    end
  end

  // Poison flags of the words that arrived (RUSER); read only for words in arr_q.
  always_ff @(posedge clk_i) begin : p_ppoison
    for (int unsigned e = 0; e < NumMshr; e++) begin
      for (int unsigned w = 0; w < WordsPerLine; w++) begin
        if (beat_oh[e] && beat_words[w]) begin
          ppoison_q[e][w] <= beat_i.poison[w&(BeatWords-1)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pmask
    if (!rst_ni) begin
      pmask_q <= '0;
      full_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < NumMshr; e++) begin
        if (alloc_oh[e]) begin
          pmask_q[e] <= alloc_wstrb_i;
          full_q[e]  <= alloc_full_i;
        end else if (mrg_oh[e] && mrg_wr_i) begin
          pmask_q[e] <= pmask_q[e] | mrg_wstrb_i;
          full_q[e]  <= full_q[e] || mrg_full_i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Install read
  // ---------------------------------------------------------------------------------------------
  logic [IdxW-1:0] inst_idx;
  assign inst_idx       = inst_idx_i[IdxW-1:0];
  assign s1_line_o      = line_q[s1_idx_i[IdxW-1:0]];
  assign inst_line_o    = line_q[inst_idx];
  assign inst_way_o     = way_q[inst_idx];
  assign inst_part_o    = part_q[inst_idx];
  assign inst_pf_o      = pf_q[inst_idx];
  assign inst_pdata_o   = inst_pdata;
  assign inst_pmask_o   = inst_pmask;
  // Poison is judged per write request (architecture, "Poison and error containment"): the words
  // that arrived poisoned stay poisoned whatever bytes the merged writes cover together, unless
  // a full-line write replaced the line.
  assign inst_poison_o  = ppoison_q[inst_idx] & arr_q[inst_idx] & ~{WordsPerLine{full_q[inst_idx]}};
  assign inst_need_o    = need_q[inst_idx];
  assign inst_rresp_o   = rresp_q[inst_idx];
  assign inst_crit_o    = crit_sent_q[inst_idx];
  assign inst_tgt_o     = tgt_q[inst_idx];
  assign inst_tgt_cnt_o = cnt_q[inst_idx];

  // Entries that need no refill ask for an install once.
  logic [NumMshr-1:0] inst_cand;
  logic [IdxW-1:0]    inst_cand_idx;
  assign inst_cand = valid_q & ~refill_q & ~inst_q;

  axl_prio_enc #(
      .N(NumMshr)
  ) u_inst_enc (
      .in_i   (inst_cand),
      .idx_o  (inst_cand_idx),
      .valid_o(inst_req_valid_o)
  );
  assign inst_req_idx_o = rec_idx(inst_cand_idx);

  // ---------------------------------------------------------------------------------------------
  // Critical-beat responses
  // ---------------------------------------------------------------------------------------------
  // An entry is ready when its needed words have arrived, or when the refill beat of this cycle
  // brings the last of them: the CRIT then takes S1 in the cycle the beat is written, and reads
  // the line buffer at S4, three edges after the write. The beat comes from the manager's fill
  // beat register (flops). Timing: for each entry and each beat position p, done_at[e][p] (the
  // needed words still missing are all in beat p) is formed from MSHR flops alone; the beat
  // selects one position (a Beats-to-1 multiplexer on beat_i.beat) and its MSHR index enables
  // one entry (a 4-bit decode), two gate levels ahead of the priority encoder beside the flop
  // term. The FILL of an entry waits while its CRIT is owed (crit_pend_o, from flops), and is
  // queued with the last beat, so it reaches S1 after the CRIT that releases the entry.
  logic [NumMshr-1:0]            crit_rdy;
  logic [NumMshr-1:0]            crit_now;  // needed words complete with this cycle's beat
  logic [NumMshr-1:0][Beats-1:0] done_at;  // the missing needed words all lie in beat p

  always_comb begin : p_crit_done
    for (int unsigned e = 0; e < NumMshr; e++) begin
      for (int unsigned p = 0; p < Beats; p++) begin
        done_at[e][p] = 1'b1;
        for (int unsigned w = 0; w < WordsPerLine; w++) begin
          if ((w >> BeatWordLog) != p) begin
            done_at[e][p] = done_at[e][p] && !(need_q[e][w] && !arr_q[e][w]);
          end
        end
      end
    end
  end

  always_comb begin : p_crit_rdy
    for (int unsigned e = 0; e < NumMshr; e++) begin
      crit_pend_o[e] = valid_q[e] && crit_want_q[e] && !crit_sent_q[e];
      crit_now[e]    = beat_oh[e] && done_at[e][beat_i.beat[BeatIdxW-1:0]];
      crit_rdy[e]    = crit_pend_o[e] && (((need_q[e] & ~arr_q[e]) == '0) || crit_now[e]);
    end
  end

  axl_prio_enc #(
      .N(NumMshr)
  ) u_crit_enc (
      .in_i   (crit_rdy),
      .idx_o  (crit_enc_idx),
      .valid_o(crit_valid_o)
  );
  assign crit_idx_o = rec_idx(crit_enc_idx);

  // ---------------------------------------------------------------------------------------------
  // Refill requests
  // ---------------------------------------------------------------------------------------------
  logic            [NumMshr-1:0] rf_req;
  logic            [NumMshr-1:0] rf_gnt;
  logic            [   IdxW-1:0] rf_idx;
  logic                          rf_any;
  logic                          rf_load;
  logic                          rf_valid_q;
  axl_refill_req_t               rf_q;

  always_comb begin : p_rf_req
    for (int unsigned e = 0; e < NumMshr; e++) begin
      rf_req[e] = valid_q[e] && refill_q[e] && !sent_q[e] && (wait_q[e] == '0);
    end
  end

  axl_rr_arb #(
      .N(NumMshr)
  ) u_rf_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rf_req),
      .advance_i  (rf_load),
      .gnt_o      (rf_gnt),
      .gnt_idx_o  (rf_idx),
      .gnt_valid_o(rf_any)
  );

  assign rf_load = rf_any && (!rf_valid_q || refill_ready_i);
  assign refill_load = rf_load ? rf_gnt : '0;
  // An allocation that needs a refill and waits for no write-back loads the output register in
  // its own cycle when no other entry requests and the register is free: one cycle less to the
  // manager than through the arbiter. The entry is allocated with `sent` set.
  assign rf_byp = alloc_i && alloc_refill_i && ((alloc_wb_wait_i & ~wb_handover_i) == '0) &&
                  !rf_any && (!rf_valid_q || refill_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rf_ctrl
    if (!rst_ni) begin
      rf_valid_q <= 1'b0;
    end else if (rf_load || rf_byp) begin
      rf_valid_q <= 1'b1;
    end else if (refill_ready_i) begin
      rf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : p_rf_data
    if (rf_load) begin
      rf_q.addr <= {line_q[rf_idx], crit_q[rf_idx]};
      rf_q.bank <= BankW'(BankIdx);
      rf_q.mshr <= rec_idx(rf_idx);
      rf_q.qos  <= qos_q[rf_idx];
      rf_q.prot <= prot_q[rf_idx];
    end else if (rf_byp) begin
      rf_q.addr <= {alloc_line_i, alloc_crit_i};
      rf_q.bank <= BankW'(BankIdx);
      rf_q.mshr <= rec_idx(free_idx);
      rf_q.qos  <= alloc_qos_i;
      rf_q.prot <= alloc_prot_i;
    end
  end

  assign refill_valid_o = rf_valid_q;
  assign refill_o = rf_q;
  assign valid_o = valid_q;
  assign sent_o = sent_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_num, (NumMshr >= 2) && (NumMshr <= MaxMshr), "NumMshr: 2 to 16")
  `AXL_ASSERT_NEVER(a_alloc_full, alloc_i && !free_any)
  `AXL_ASSERT(a_merge_valid, (mrg_rd_i || mrg_wr_i) |-> valid_q[mrg_idx_i[IdxW-1:0]])
  `AXL_ASSERT_NEVER(a_merge_both, mrg_rd_i && mrg_wr_i)
  // The line buffer's shared S4 write data serves one of them per cycle.
  `AXL_ASSERT_NEVER(a_alloc_and_merge, alloc_i && (mrg_rd_i || mrg_wr_i))
  `AXL_ASSERT(a_merge_tgt_room, mrg_rd_i |-> (cnt_q[mrg_idx_i[IdxW-1:0]] < TgtCntW'(MaxTgt)))
  `AXL_ASSERT(a_merge_wr_no_read, mrg_wr_i |-> !has_rd_q[mrg_idx_i[IdxW-1:0]])
  `AXL_ASSERT(a_release_valid, inst_release_i |-> valid_q[inst_idx])
  `AXL_ASSERT_ONEHOT0(a_lookup_onehot, lk_hit_q)
  `AXL_ASSERT(a_free_bound, 32'(free_cnt_o) <= NumMshr)
  `AXL_ASSERT_HANDSHAKE(a_refill_stable, refill_valid_o, refill_ready_i, refill_o)
  `AXL_ASSERT_KNOWN(a_known, {refill_valid_o, free_cnt_o, inst_req_valid_o, crit_valid_o})
  `AXL_ELAB_CHECK(gen_chk_beats, (Beats == 4) || (Beats == 8), "MemDataW must be 64 or 128")
  // A refill beat belongs to an entry whose refill was sent and whose line is not complete, and
  // carries words that have not arrived yet (every beat of a line arrives once).
`ifndef AXL_ASSERT_OFF
  logic [IdxW-1:0] chk_beat_idx;
  logic            chk_beat_ok;  // the beat's entry waits for its refill
  assign chk_beat_idx = beat_i.mshr[IdxW-1:0];
  assign chk_beat_ok = valid_q[chk_beat_idx] && refill_q[chk_beat_idx] && sent_q[chk_beat_idx] &&
      (32'(beat_i.mshr) < NumMshr);
`endif
  `AXL_ASSERT(a_beat_waiting, beat_valid_i |-> chk_beat_ok)
  `AXL_ASSERT(a_beat_once, beat_valid_i |-> ((arr_q[beat_i.mshr[IdxW-1:0]] & beat_words) == '0))
  `AXL_ASSERT(a_beat_in_line, beat_valid_i |-> (32'(beat_i.beat) < Beats))
  // The last beat completes the line.
  `AXL_ASSERT(a_beat_last,
              beat_valid_i |-> (beat_i.last == ((arr_q[beat_i.mshr[IdxW-1:0]] | beat_words) == '1)))
  // A CRIT is taken only for an entry that owes one and has its needed words; an entry is
  // released (FILL at S4) only after its CRIT was issued.
  `AXL_ASSERT(a_crit_take_ready, crit_take_i |-> crit_valid_o)
  `AXL_ASSERT_NEVER(a_rf_byp_and_load, rf_byp && rf_load)
  `AXL_ASSERT_NEVER(a_release_crit_owed, inst_release_i && crit_pend_o[inst_idx])
  `AXL_ASSERT_NEVER(a_merge_wr_crit, mrg_wr_i && crit_want_q[mrg_idx_i[IdxW-1:0]])
  for (genvar i = 0; i < NumMshr; i++) begin : gen_unique
    for (genvar j = i + 1; j < NumMshr; j++) begin : gen_pair
      `AXL_ASSERT_NEVER(a_no_duplicate_line, valid_q[i] && valid_q[j] && (line_q[i] == line_q[j]))
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
