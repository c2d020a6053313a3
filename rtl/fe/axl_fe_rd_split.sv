// Read burst splitter of the port front end: AR acceptance (32 reads outstanding), AR queue, two
// split contexts, AXI checks, per-line scratchpad decode and the split of bursts into line
// requests, one reorder slot each.
//
// An AR is accepted while fewer than 32 reads are outstanding (accepted, last slot not yet
// released by the reorder buffer), independent of the reorder slots in use. The AR queue (32
// entries, falls through when empty) feeds two split contexts in AR order; an empty context
// works on the queue head in the same cycle it is loaded. Each cycle one context offers one
// segment (the beats of its burst inside one line): the older context, unless it holds 16 or
// more slots while the younger one has a segment, and the younger only if its ID differs from
// the older's (slots of one ID are allocated in AR order). A burst that fails the AXI checks
// takes one data-less slot for all its beats; a line in a scratchpad slot beyond the
// scratchpad ways takes a data-less DECERR slot for its beats. Neither issues a request.
// Latency: an AR handshake at edge 0 on an idle port presents its first line request in the
// same cycle; the request multiplexer registers it at edge 0.
// Handshakes: AR valid/ready; slot allocation with the reorder buffer (present/fire); the line
// request is valid/ready toward the request multiplexer, with its tag from the reserved slot
// (payload stable while refused: the offering context is held).
`include "axl_assert.svh"

module axl_fe_rd_split #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned PortIdx = 0,  // index of this port (request src)
    localparam int unsigned NumWays = Cfg.NumWays,
    localparam int unsigned WayCntW = $clog2(NumWays + 1),
    localparam int unsigned SlotW = axl_fe_pkg::RobSlotW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // AR channel
    input logic ar_valid_i,  // AR valid
    output logic ar_ready_o,  // fewer than 32 reads outstanding
    input axl_pkg::axl_ax_t ar_i,  // AR payload
    // Scratchpad window
    // The window is aligned to its size: the base bits inside it are not compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [axl_pkg::AddrW-1:0] spm_base_i,  // window base
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumWays-1:0][axl_pkg::WayW-1:0] spm_way_i,  // way of each slot
    input logic [WayCntW-1:0] spm_num_ways_i,  // number of scratchpad ways
    // Reorder slot allocation
    input logic alloc_avail_i,  // a slot may be allocated
    input logic [SlotW-1:0] alloc_slot_i,  // the slot
    output logic alloc_present_o,  // a segment is offered
    output logic busy_o,  // a segment may be offered: a context, a queued AR or AR valid
    output logic alloc_fire_o,  // the slot is allocated
    output axl_fe_pkg::rob_meta_t alloc_meta_o,  // slot attributes
    // Slot releases of read bursts (registered in the reorder buffer)
    input logic rel_valid_i,  // a read slot was released
    input logic rel_ctx_i,  // the context that allocated it
    input logic rel_last_i,  // it was its burst's last slot
    // Line requests
    output logic req_valid_o,  // line request valid
    input logic req_ready_i,  // taken by the multiplexer
    output axl_pkg::axl_req_cmd_t req_o,  // line request (no payload)
    // Exclusive slots
    output logic excl_set_valid_o,  // exclusive read issued
    output axl_fe_pkg::excl_rec_t excl_set_o,  // its attributes
    input logic [axl_pkg::ExclSlotW-1:0] excl_slot_i  // the slot it takes
);

  localparam int unsigned ArQueueDepth = axl_pkg::PortRdOutstanding;  // every accepted AR fits
  localparam int unsigned QCntW = $clog2(ArQueueDepth + 1);
  localparam int unsigned OutW = $clog2(axl_pkg::PortRdOutstanding + 1);
  localparam logic [OutW-1:0] OutMax = OutW'(axl_pkg::PortRdOutstanding);
  localparam logic [OutW-1:0] OutOne = OutW'(1'b1);
  localparam int unsigned HeldW = $clog2(axl_fe_pkg::RobSlots + 1);
  localparam logic [HeldW-1:0] HeldCap = HeldW'(axl_fe_pkg::RobSlots / 2);  // yield threshold
  localparam logic [HeldW-1:0] HeldOne = HeldW'(1'b1);
  localparam int unsigned NumCtx = 2;
  localparam int unsigned OffW = axl_pkg::OffW;
  localparam int unsigned PageW = axl_fe_pkg::PageW;
  localparam int unsigned CntW = axl_fe_pkg::BeatCntW;
  localparam int unsigned BeatLog = $clog2(Cfg.PortDataW / 8);
  localparam int unsigned WinLog = $clog2(Cfg.CacheBytes);  // window size log2
  localparam int unsigned BankSelW = axl_pkg::cfg_bank_sel_w(Cfg);
  localparam int unsigned SlotLsb = WinLog - axl_pkg::cfg_way_w(Cfg);  // scratchpad slot bits
  localparam int unsigned SpmSlotW = axl_pkg::cfg_way_w(Cfg);
  localparam logic [6:0] LineBeatsMax = 7'(axl_pkg::LineBytes);
  localparam logic [CntW-1:0] OneBeat = CntW'(1'b1);
  localparam logic [PageW-OffW-1:0] OneLine = (PageW - OffW)'(1'b1);

  // AR acceptance and queue
  logic ar_hs;
  logic [OutW-1:0] out_d, out_q;  // reads outstanding
  logic q_push;
  logic q_out_valid;
  logic q_out_ready;
  axl_fe_pkg::ar_rec_t q_head;
  logic [QCntW-1:0] q_count;
  logic q_in_ready;
  logic src_valid;  // an AR for an empty context: the queue head, else the AR input
  axl_fe_pkg::ar_rec_t src_rec;
  axl_pkg::axl_ax_t src_ax;
  logic take;  // an empty context loads src_rec

  // Split contexts: registered state and the view (the queue head while loading)
  logic [NumCtx-1:0] cv_d, cv_q;
  // AxCACHE and AWATOP do not change a read (every access is cacheable).
  /* verilator lint_off UNUSEDSIGNAL */
  axl_fe_pkg::ar_rec_t crec_q[NumCtx];  // the context's AR
  axl_pkg::axl_ax_t vax[NumCtx];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PageW-1:0] caddr_d[NumCtx];  // page offset of the current segment
  logic [PageW-1:0] caddr_q[NumCtx];
  logic [CntW-1:0] cleft_d[NumCtx];  // beats not yet split off
  logic [CntW-1:0] cleft_q[NumCtx];
  logic [NumCtx-1:0] cfirst_d, cfirst_q;  // no segment of the burst taken yet
  logic [NumCtx-1:0][HeldW-1:0] held_d, held_q;  // slots allocated by the context, unreleased
  logic old_d, old_q;  // older context while both are valid
  logic [NumCtx-1:0] fill;  // the context loads src_rec this cycle
  logic [NumCtx-1:0] vv;  // view valid
  logic [PageW-1:0] vaddr[NumCtx];
  logic [CntW-1:0] vleft[NumCtx];
  logic [NumCtx-1:0] vfirst;
  logic fill_idx;
  logic old_idx;
  logic young_idx;
  logic [NumCtx-1:0] blocked;
  logic [NumCtx-1:0] pres;
  logic sel;  // context offering this cycle
  logic hold_d, hold_q;  // offered last cycle without firing: keep the context
  logic hold_ctx_q;

  // Decode per context
  logic [NumCtx-1:0] proto_err;
  logic [NumCtx-1:0] in_window;
  logic [SpmSlotW-1:0] spm_slot[NumCtx];
  logic [NumCtx-1:0] seg_decerr;
  logic [NumCtx-1:0] no_req;  // the segment takes a data-less slot
  logic [NumCtx-1:0] excl;
  logic [NumCtx-1:0] wrap_in_line;
  logic [PageW-1:0] cmask[NumCtx];
  logic [CntW-1:0] seg_beats[NumCtx];
  logic [NumCtx-1:0] seg_last;
  logic [PageW-1:0] seg_next[NumCtx];
  logic [6:0] to_line_end[NumCtx];
  logic [axl_pkg::WordsPerLine-1:0] need_words[NumCtx];  // 64-bit words the segment reads
  logic [axl_pkg::BankW-1:0] spm_bank[NumCtx];

  // ---------------------------------------------------------------------------------------------
  // AR acceptance and queue
  // ---------------------------------------------------------------------------------------------
  // ar_ready_o depends only on flops (outstanding count, reset flag). AR is refused during reset
  // and in the first cycle after it: the top level's reset synchronizer may still hold this
  // unit in reset while the manager sees its own reset released, and a handshake then would be
  // lost.
  logic ready_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ready_en
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  assign ar_ready_o = ready_en_q && (out_q != OutMax);
  assign ar_hs = ar_valid_i && ar_ready_o;

  always_comb begin : p_outstanding
    out_d = out_q;
    if (ar_hs) out_d = out_d + OutOne;
    if (rel_valid_i && rel_last_i) out_d = out_d - OutOne;
  end

  // The queue has no fall-through: an AR that finds the queue empty and a context free goes
  // into the context in its handshake cycle without entering the queue (the bypass below), so
  // the queue's storage is only read from its registered head. The queue keeps its head and
  // next entry in registers and the rest in a two-port RAM (on the platform's macros on ASAP7).
  assign q_push = ar_hs && !(take && !q_out_valid);

  axl_fifo_ram #(
      .Width($bits(axl_fe_pkg::ar_rec_t)),
      .Depth(ArQueueDepth)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .flush_i    (1'b0),
      .in_valid_i (q_push),
      .in_ready_o (q_in_ready),
      .in_data_i  (axl_fe_pkg::ar_rec(ar_i)),
      .out_valid_o(q_out_valid),
      .out_ready_i(q_out_ready),
      .out_data_o (q_head),
      .count_o    (q_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Context views and selection
  // ---------------------------------------------------------------------------------------------
  // The oldest AR not in a context (the queue head, else the AR of this handshake) loads into an
  // empty context (context 0 first) and is worked on in the same cycle, so an AR that finds the
  // port idle offers its first segment at once.
  assign src_valid = q_out_valid || ar_hs;
  assign src_rec = q_out_valid ? q_head : axl_fe_pkg::ar_rec(ar_i);
  assign src_ax = axl_fe_pkg::ar_ax(src_rec);
  assign take = src_valid && !(cv_q[0] && cv_q[1]);
  assign q_out_ready = take && q_out_valid;
  assign fill_idx = cv_q[0];

  always_comb begin : p_view
    for (int unsigned c = 0; c < NumCtx; c++) begin
      fill[c]   = take && (fill_idx == 1'(c));
      vv[c]     = cv_q[c] || fill[c];
      vax[c]    = cv_q[c] ? axl_fe_pkg::ar_ax(crec_q[c]) : src_ax;
      vaddr[c]  = cv_q[c] ? caddr_q[c] : src_rec.addr[PageW-1:0];
      vleft[c]  = cv_q[c] ? cleft_q[c] : (CntW'(src_rec.len) + OneBeat);
      vfirst[c] = cv_q[c] ? cfirst_q[c] : 1'b1;
    end
  end

  // Age: with both contexts valid the register tells; otherwise the only valid one is older.
  always_comb begin : p_age
    if (cv_q[0] && cv_q[1]) begin
      old_idx = old_q;
    end else if (cv_q[0] || cv_q[1]) begin
      old_idx = cv_q[1];
    end else begin
      old_idx = fill_idx;
    end
    young_idx = !old_idx;
  end

  // The younger context waits while the older one holds a burst of the same ID; the older one
  // yields while it holds half the slots or more and the younger one has a segment.
  always_comb begin : p_select
    blocked = '0;
    blocked[young_idx] = vv[old_idx] && (vax[old_idx].id == vax[young_idx].id);
    pres = vv & ~blocked;
    if (hold_q) begin
      sel = hold_ctx_q;
    end else if (pres[old_idx] && !((held_q[old_idx] >= HeldCap) && pres[young_idx])) begin
      sel = old_idx;
    end else begin
      sel = young_idx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decode per context: AXI checks, scratchpad window and slot of the current line, segment
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    // Only the scratchpad slot bits of the segment address are read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [axl_pkg::AddrW-1:0] seg_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic is_wrap;
    logic [OffW-1:0] off_aligned;
    logic [PageW-1:0] line_next;

    assign seg_addr = {vax[c].addr[axl_pkg::AddrW-1:PageW], vaddr[c]};

    always_comb begin : p_decode
      proto_err[c] = axl_fe_pkg::burst_illegal(vax[c], 3'(BeatLog));
      in_window[c] = (vax[c].addr[axl_pkg::AddrW-1:WinLog] == spm_base_i[axl_pkg::AddrW-1:WinLog]);
      // The slot bits may lie inside the 4 KiB page (slots under 4 KiB): decoded per line.
      spm_slot[c] = seg_addr[SlotLsb+:SpmSlotW];
      seg_decerr[c] = in_window[c] && (WayCntW'(spm_slot[c]) >= spm_num_ways_i);
      no_req[c] = proto_err[c] || seg_decerr[c];
      excl[c] = vax[c].lock && axl_fe_pkg::excl_legal(vax[c]) && axl_fe_pkg::excl_one_line(vax[c]);
    end

    always_comb begin : p_segment
      is_wrap = (vax[c].burst == axl_pkg::AXL_BURST_WRAP);
      cmask[c] = axl_fe_pkg::wrap_mask(vax[c].len[3:0], vax[c].size);
      wrap_in_line[c] = is_wrap && (cmask[c][PageW-1:OffW] == '0);
      off_aligned = vaddr[c][OffW-1:0] & ~axl_fe_pkg::size_mask(vax[c].size) [OffW-1:0];
      to_line_end[c] = (LineBeatsMax - 7'(off_aligned)) >> vax[c].size;
      if (wrap_in_line[c] || (vleft[c] <= CntW'(to_line_end[c]))) begin
        seg_beats[c] = vleft[c];
      end else begin
        seg_beats[c] = CntW'(to_line_end[c]);
      end
      seg_last[c] = proto_err[c] || (seg_beats[c] == vleft[c]);
      // The next segment starts at the next line; a WRAP container wraps it to its start.
      line_next   = {vaddr[c][PageW-1:OffW] + OneLine, OffW'(1'b0)};
      seg_next[c] = is_wrap ? ((vaddr[c] & ~cmask[c]) | (line_next & cmask[c])) : line_next;
    end

    // Words of the line that the segment reads, for the bank's critical-beat response: a WRAP
    // burst inside the line reads its whole container (the word of the address when the
    // container is narrower than a word); any other segment the bytes from its aligned start
    // to its end, seg_beats << size of them (at most to the line end).
    logic [6:0] seg_end;
    always_comb begin : p_need
      seg_end = 7'(off_aligned) + (7'(seg_beats[c]) << vax[c].size);
      for (int unsigned w = 0; w < axl_pkg::WordsPerLine; w++) begin
        if (wrap_in_line[c]) begin
          need_words[c][w] = (3'(w) == vaddr[c][OffW-1:3]) ||
              ((OffW'(8 * w) & ~cmask[c][OffW-1:0]) == (vaddr[c][OffW-1:0] & ~cmask[c][OffW-1:0]));
        end else begin
          need_words[c][w] = (7'(8 * w + 7) >= 7'(off_aligned)) && (7'(8 * w) < seg_end);
        end
      end
    end

    // The bank bits are the low line-address bits: they change from line to line of a burst.
    if (BankSelW == axl_pkg::BankW) begin : gen_spm_bank
      assign spm_bank[c] = vaddr[c][OffW+:axl_pkg::BankW];
    end else if (BankSelW > 0) begin : gen_spm_bank_narrow
      assign spm_bank[c] = {{(axl_pkg::BankW - BankSelW) {1'b0}}, vaddr[c][OffW+:BankSelW]};
    end else begin : gen_spm_bank_one
      assign spm_bank[c] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot allocation and line request of the offering context
  // ---------------------------------------------------------------------------------------------
  assign alloc_present_o = pres[sel] && alloc_avail_i;
  // From registers and ARVALID only: the reorder buffer grants an atomic's slot on it.
  assign busy_o = (cv_q != '0) || q_out_valid || ar_valid_i;
  assign req_valid_o = alloc_present_o && !no_req[sel];
  assign alloc_fire_o = alloc_present_o && (no_req[sel] || req_ready_i);
  assign hold_d = req_valid_o && !req_ready_i;

  always_comb begin : p_meta
    alloc_meta_o           = '0;
    alloc_meta_o.id        = vax[sel].id;
    alloc_meta_o.offset    = vaddr[sel][OffW-1:0];
    alloc_meta_o.beats     = proto_err[sel] ? vleft[sel] : seg_beats[sel];
    alloc_meta_o.size      = vax[sel].size;
    alloc_meta_o.wrap_mask = wrap_in_line[sel] ? cmask[sel][OffW-1:0] : '1;
    alloc_meta_o.last      = seg_last[sel];
    alloc_meta_o.no_data   = no_req[sel];
    alloc_meta_o.err_resp  = proto_err[sel] ? axl_pkg::AXL_RESP_SLVERR : axl_pkg::AXL_RESP_DECERR;
    alloc_meta_o.excl      = excl[sel];
    alloc_meta_o.rd        = 1'b1;
    alloc_meta_o.ctx       = sel;
  end

  always_comb begin : p_req
    req_o            = '0;
    req_o.op         = in_window[sel] ? axl_pkg::AXL_OP_SPM_READ : axl_pkg::AXL_OP_READ;
    req_o.addr       = {vax[sel].addr[axl_pkg::AddrW-1:PageW], vaddr[sel]};
    req_o.src        = axl_pkg::axl_src_e'(PortIdx);
    req_o.tag        = {axl_fe_pkg::TagKindRob, alloc_slot_i};
    req_o.part       = axl_fe_pkg::user_part(vax[sel].user, Cfg.NumParts);
    req_o.pf_hint    = axl_fe_pkg::user_pf_hint(vax[sel].user);
    req_o.qos        = vax[sel].qos;
    req_o.alloc      = 1'b1;
    req_o.bank_valid = in_window[sel];
    req_o.bank       = spm_bank[sel];
    req_o.way        = in_window[sel] ? spm_way_i[spm_slot[sel]] : '0;
    req_o.prot       = vax[sel].prot;
    req_o.amo_be     = 1'b0;
    req_o.excl       = excl[sel];
    req_o.excl_slot  = excl_slot_i;
    req_o.need_words = need_words[sel];
  end

  // A one-line exclusive read has one segment: its slot is stored when its request is taken.
  assign excl_set_valid_o = alloc_fire_o && vfirst[sel] && excl[sel] && !no_req[sel];
  assign excl_set_o = '{
          id: vax[sel].id,
          addr: vax[sel].addr,
          size: vax[sel].size,
          len: vax[sel].len[axl_fe_pkg::ExclLenW-1:0]
      };

  // ---------------------------------------------------------------------------------------------
  // Context next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_ctx_next
    for (int unsigned c = 0; c < NumCtx; c++) begin
      cv_d[c]     = vv[c];
      caddr_d[c]  = vaddr[c];
      cleft_d[c]  = vleft[c];
      cfirst_d[c] = vfirst[c];
      if (alloc_fire_o && (sel == 1'(c))) begin
        cv_d[c]     = !seg_last[c];
        caddr_d[c]  = seg_next[c];
        cleft_d[c]  = vleft[c] - seg_beats[c];
        cfirst_d[c] = 1'b0;
      end
      held_d[c] = held_q[c];
      if (alloc_fire_o && (sel == 1'(c))) held_d[c] = held_d[c] + HeldOne;
      if (rel_valid_i && (rel_ctx_i == 1'(c))) held_d[c] = held_d[c] - HeldOne;
    end
  end

  // A context loaded while the other one stays valid is the younger one.
  always_comb begin : p_old_next
    old_d = old_q;
    if (cv_d[0] && cv_d[1]) begin
      if (!cv_q[0]) begin
        old_d = 1'b1;
      end else if (!cv_q[1]) begin
        old_d = 1'b0;
      end
    end else if (cv_d[0] || cv_d[1]) begin
      old_d = cv_d[1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      out_q      <= '0;
      cv_q       <= '0;
      cfirst_q   <= '0;
      held_q     <= '0;
      old_q      <= 1'b0;
      hold_q     <= 1'b0;
      hold_ctx_q <= 1'b0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        cleft_q[c] <= '0;
      end
    end else begin
      out_q      <= out_d;
      cv_q       <= cv_d;
      cfirst_q   <= cfirst_d;
      held_q     <= held_d;
      old_q      <= old_d;
      hold_q     <= hold_d;
      hold_ctx_q <= sel;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        cleft_q[c] <= cleft_d[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_data
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (fill[c] || (alloc_fire_o && (sel == 1'(c)))) begin
        caddr_q[c] <= caddr_d[c];
      end
    end
  end

  // A context's AR changes only when the context loads one: one clock-gated group per context,
  // whose enable does not depend on the allocation.
  for (genvar c = 0; c < NumCtx; c++) begin : gen_crec
    axl_cg_reg #(
        .Width($bits(axl_fe_pkg::ar_rec_t))
    ) u_crec (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (fill[c]),
        .d_i        (src_rec),
        .q_o        (crec_q[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  logic [HeldW:0] held_sum;
  assign held_sum = {1'b0, held_q[0]} + {1'b0, held_q[1]};

  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_port, PortIdx < Cfg.NumPorts, "PortIdx beyond NumPorts")
  `AXL_ELAB_CHECK(gen_chk_slot, SlotLsb >= OffW + BankSelW, "scratchpad slot bits overlap")
  `AXL_ASSERT(a_req_hs, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o.tag)
                        && $stable(req_o.addr))
  // Acceptance: never more than 32 reads outstanding, and the queue never overflows.
  `AXL_ASSERT(a_out_bound, out_q <= OutMax)
  `AXL_ASSERT_NEVER(a_out_underflow, rel_valid_i && rel_last_i && (out_q == '0) && !ar_hs)
  `AXL_ASSERT_NEVER(a_ar_overflow, q_push && !q_in_ready)
  `AXL_ASSERT(a_queue_bound, 32'(q_count) + 32'(cv_q[0]) + 32'(cv_q[1]) <= 32'(out_q))
  // Slot accounting per context stays within the reorder buffer.
  `AXL_ASSERT(a_held_bound, 32'(held_sum) <= axl_fe_pkg::RobSlots)
  `AXL_ASSERT_NEVER(a_held_underflow, rel_valid_i && (held_q[rel_ctx_i] == '0))
  // One ID's slots are allocated in AR order: two contexts never offer the same ID at once.
  `AXL_ASSERT(a_ctx_id, alloc_fire_o && vv[!sel] && vax[!sel].id == vax[sel].id |-> sel == old_idx)
  `AXL_ASSERT(a_hold_present, hold_q |-> pres[hold_ctx_q])
  `AXL_ASSERT(a_left_nonzero, vv[sel] |-> vleft[sel] != '0)
  `AXL_ASSERT(a_seg_nonzero, vv[sel] |-> seg_beats[sel] != '0)
  logic seg_fits;  // the offered segment ends inside its line
  assign seg_fits = proto_err[sel] || wrap_in_line[sel] ||
      (seg_beats[sel] <= CntW'(to_line_end[sel]));
  `AXL_ASSERT(a_seg_in_line, vv[sel] |-> seg_fits)
  `AXL_ASSERT(a_busy, alloc_present_o |-> busy_o)
  `AXL_ASSERT_KNOWN(a_known, {ar_ready_o, req_valid_o, alloc_fire_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
