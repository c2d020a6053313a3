// Maintenance engine: clean, invalidate or clean-and-invalidate by address range, set and way,
// way mask, partition or whole cache, and the barrier command, as requests into the banks.
//
// A four-entry queue takes commands from the register block. The walker issues one request per
// cycle: one per line of a range of at most the cache's line count (hashed to its bank by the
// crossbar), one for a set/way command, one per (bank, set, way) for a partition, a way mask, the
// whole cache or a larger range (bank fastest, then set, then the ways of the mask), so that
// consecutive requests to one bank never name the same set. The requests of a larger range carry
// range_match; the banks act only on lines inside mnt_range_o. Every command with line requests
// (set/way ones too) then waits for every answer and sends one AXL_OP_SYNC per bank; a barrier
// command is the SYNCs alone. A request takes a credit slot of its bank (sixteen per bank), tag
// {bank, slot}. Commands complete in order when walked and answered, done_o pulsing with
// status_o (OKAY or the command's first error answer); four contexts let the walker start the
// next command while answers are outstanding.
// Latency: a command taken in cycle t issues its first request on req_valid_o at t+3; done_o
// pulses three cycles after the last answer arrives. Handshakes: cmd valid/ready (cmd_ready_o
// from a flop); req valid/ready through a spill register (req_valid_o from a flop); rsp
// valid/ready, rsp_ready_o always high. busy_o is high from the cycle after a command is taken
// until the cycle of the last done_o pulse.
`include "axl_assert.svh"

module axl_maint #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway  // configuration
) (
    input  logic                     clk_i,        // clock
    input  logic                     rst_ni,       // asynchronous reset, active low
    input  logic                     test_mode_i,  // scan test mode
    // Configuration: the bank hash of range requests; the other fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  axl_pkg::axl_csr_t        csr_i,        // register values
    // Commands from the register block. Set, way and bank bits above the configuration's
    // widths are not read.
    input  logic                     cmd_valid_i,  // command valid
    output logic                     cmd_ready_o,  // queue has room
    input  axl_pkg::axl_mnt_cmd_t    cmd_i,        // command
    /* verilator lint_on UNUSEDSIGNAL */
    // Status
    output logic                     done_o,       // one-cycle pulse per completed command
    output axl_pkg::axl_mnt_status_t status_o,     // status of that command, with done_o
    output logic                     busy_o,       // a command queued or running
    // Range of the filtered range walk, to every bank (from flops)
    output axl_pkg::axl_mnt_range_t  mnt_range_o,  // bounds, changed only at a filtered start
    // Requests to the crossbar (requester NumPorts+1)
    output logic                     req_valid_o,  // request valid
    input  logic                     req_ready_i,  // request taken
    output axl_pkg::axl_req_t        req_o,        // request
    // Responses from the crossbar: tag and resp are used
    input  logic                     rsp_valid_i,  // response valid
    output logic                     rsp_ready_o,  // always high
    /* verilator lint_off UNUSEDSIGNAL */
    input  axl_pkg::axl_rsp_t        rsp_i         // response
    /* verilator lint_on UNUSEDSIGNAL */
);

  import axl_pkg::*;
  import axl_maint_pkg::*;

  // Geometry of the walk index {way, set, bank}.
  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);  // bank bits, 0 for one bank
  localparam int unsigned BankIdxW = idx_w(NumBanks);  // bank index, at least one bit
  localparam int unsigned SetW = cfg_set_w(Cfg);  // set bits
  localparam int unsigned WayIdxW = cfg_way_w(Cfg);  // way bits
  localparam int unsigned SetBankW = BankSelW + SetW;  // set and bank bits
  localparam int unsigned WalkW = SetBankW + WayIdxW;  // walk index bits
  localparam int unsigned NumLines = Cfg.CacheBytes / LineBytes;  // lines of the whole cache
  localparam int unsigned NumCredits = MntBankCredits * NumBanks;  // credits in all
  localparam logic [LineAddrW-1:0] WalkLast = LineAddrW'(NumLines - 1);
  localparam logic [LineAddrW-1:0] BankMask = LineAddrW'((64'(1) << BankSelW) - 1);
  localparam logic [LineAddrW-1:0] SetMask = LineAddrW'((64'(1) << SetW) - 1);
  localparam logic [LineAddrW-1:0] WayMask = LineAddrW'((64'(1) << WayIdxW) - 1);
  localparam logic [LineAddrW-1:0] SetBankMask = LineAddrW'((64'(1) << SetBankW) - 1);
  localparam logic [MaxWays-1:0] CfgWays = MaxWays'((64'(1) << NumWays) - 1);
  localparam logic [LineAddrW-1:0] PosOne = 1;
  localparam logic [MaxWays-1:0] WayOne = 1;
  localparam logic [MaxWays-1:0] WayTwo = 2;
  localparam logic [MntCtxW-1:0] CtxOne = 1;
  localparam logic [MntCntW-1:0] CntOne = 1;
  localparam logic [BankIdxW-1:0] BankOne = 1;
  localparam logic [BankIdxW-1:0] BankLast = BankIdxW'(NumBanks - 1);

  // Walk index of (bank, set, way).
  function automatic logic [LineAddrW-1:0] walk_index(logic [BankW-1:0] bank, logic [15:0] set,
                                                      logic [WayW-1:0] way);
    logic [LineAddrW-1:0] idx;
    idx = (LineAddrW'(way) & WayMask) << SetBankW;
    idx = idx | ((LineAddrW'(set) & SetMask) << BankSelW);
    idx = idx | (LineAddrW'(bank) & BankMask);
    return idx;
  endfunction

  // Lowest and highest way set in a mask (zero for an empty mask): priority logic over the
  // command's flops at the queue input.
  function automatic logic [WayW-1:0] low_way(logic [MaxWays-1:0] m);
    logic [WayW-1:0] w;
    w = '0;
    for (int i = MaxWays - 1; i >= 0; i--) begin
      if (m[i]) w = WayW'(unsigned'(i));
    end
    return w;
  endfunction

  function automatic logic [WayW-1:0] high_way(logic [MaxWays-1:0] m);
    logic [WayW-1:0] w;
    w = '0;
    for (int unsigned i = 0; i < MaxWays; i++) begin
      if (m[i]) w = WayW'(i);
    end
    return w;
  endfunction

  // Bank operation of a command operation. The reserved code is rejected by the register block
  // (assertion below); it would clean, which loses no data.
  function automatic axl_op_e bank_op(axl_mnt_op_e op);
    axl_op_e o;
    case (op)
      AXL_MNT_CLEAN:       o = AXL_OP_CLEAN;
      AXL_MNT_INVAL:       o = AXL_OP_INVAL;
      AXL_MNT_CLEAN_INVAL: o = AXL_OP_CLEAN_INVAL;
      AXL_MNT_RSVD:        o = AXL_OP_CLEAN;
      default:             o = AXL_OP_CLEAN;
    endcase
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------------------------
  axl_mnt_entry_t                                   cmd_entry;  // command as queued
  axl_mnt_entry_t                                   head;  // queue head
  logic                                             head_valid;
  logic                                             start;  // walker takes the head
  logic           [$clog2(MaintQueueDepth + 1)-1:0] queue_count;

  // The range check, the choice of a range's walk and the way-mask bounds are computed here, on
  // the register block's command flops, so that the walker loads a command through at most a
  // two-way select.
  always_comb begin : p_cmd_entry
    logic [MaxWays-1:0] ways;  // ways of a way-mask command inside the configuration
    logic [LineAddrW-1:0] span;  // lines of a range minus one
    logic big;  // a range of more lines than the cache
    ways                 = cmd_i.way_mask & CfgWays;
    span                 = cmd_i.line_hi - cmd_i.line_lo;
    big                  = (cmd_i.line_hi >= cmd_i.line_lo) && ((span >> WalkW) != '0);
    cmd_entry            = '0;
    cmd_entry.op         = bank_op(cmd_i.op);
    cmd_entry.setway     = (cmd_i.scope != AXL_MNT_BY_RANGE);
    cmd_entry.part_match = (cmd_i.scope == AXL_MNT_BY_PART);
    cmd_entry.part       = (cmd_i.scope == AXL_MNT_BY_PART) ? cmd_i.part : '0;
    cmd_entry.barrier    = 1'b1;
    cmd_entry.way_mask   = CfgWays;
    cmd_entry.first      = '0;
    cmd_entry.last       = WalkLast;
    case (cmd_i.scope)
      AXL_MNT_BY_RANGE: begin
        // Walked by line, or, for more lines than the cache, as a walk of the whole cache with
        // the range filter; first and last then carry the bounds into the range register.
        cmd_entry.first  = cmd_i.line_lo;
        cmd_entry.last   = cmd_i.line_hi;
        cmd_entry.empty  = (cmd_i.line_hi < cmd_i.line_lo);
        cmd_entry.setway = big;
        cmd_entry.filter = big;
      end
      AXL_MNT_BY_SETWAY: begin
        // A set/way request names no line, so the bank cannot hold it for the write-backs of a
        // line in flight: the barrier covers them.
        cmd_entry.first = walk_index(cmd_i.bank, cmd_i.set, cmd_i.way);
        cmd_entry.last  = walk_index(cmd_i.bank, cmd_i.set, cmd_i.way);
      end
      AXL_MNT_BY_WAYS: begin
        cmd_entry.way_mask = ways;
        cmd_entry.empty    = (ways == '0);
        cmd_entry.first    = walk_index('0, '0, low_way(ways));
        cmd_entry.last     = walk_index('1, '1, high_way(ways));
      end
      AXL_MNT_SYNC: begin
        cmd_entry.empty = 1'b1;
      end
      AXL_MNT_BY_PART, AXL_MNT_ALL: ;  // every way, every set of every bank
      default: begin
        // Undefined scopes are rejected by the register block (assertion below); such a command
        // would complete without a request.
        cmd_entry.empty   = 1'b1;
        cmd_entry.barrier = 1'b0;
      end
    endcase
  end

  axl_fifo #(
      .Width      ($bits(axl_mnt_entry_t)),
      .Depth      (MaintQueueDepth),
      .FallThrough(1'b0)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .flush_i    (1'b0),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_entry),
      .out_valid_o(head_valid),
      .out_ready_i(start),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Contexts: per command walked or awaiting responses, in order from ret_ctx_q to walk_ctx_q
  // ---------------------------------------------------------------------------------------------
  logic [MntCtxs-1:0] ctx_valid_d;
  logic [MntCtxs-1:0] ctx_valid_q;  // context holds a command
  logic [MntCtxs-1:0] ctx_walked_d;
  logic [MntCtxs-1:0] ctx_walked_q;  // every request of the command was issued
  logic [MntCtxs-1:0][MntCntW-1:0] ctx_cnt_d;
  logic [MntCtxs-1:0][MntCntW-1:0] ctx_cnt_q;  // requests outstanding per context
  axl_resp_e [MntCtxs-1:0] ctx_status_d;
  axl_resp_e [MntCtxs-1:0] ctx_status_q;  // first error answer, else OKAY
  logic [MntCtxW-1:0] walk_ctx_d;
  logic [MntCtxW-1:0] walk_ctx_q;  // context of the command being walked
  logic [MntCtxW-1:0] ret_ctx_d;
  logic [MntCtxW-1:0] ret_ctx_q;  // oldest context, next to complete
  logic retire;  // the oldest command completes
  logic done_q;
  axl_resp_e status_q;
  logic walk_end;  // the walked context gets its last request

  // ---------------------------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------------------------
  axl_mnt_walk_e state_d;
  // Encoding as written: Yosys's FSM optimization did not finish on Gateway's whole top.
  (* fsm_encoding = "none" *)
  axl_mnt_walk_e state_q;
  logic [LineAddrW-1:0] pos_d;
  logic [LineAddrW-1:0] pos_q;  // position of the next line request
  logic [LineAddrW-1:0] pos_next;  // position after pos_q
  logic [LineAddrW-1:0] last_q;  // last position of the command
  axl_op_e op_q;  // operation of the command
  logic setway_q;  // positions are walk indices
  logic part_match_q;  // partition filter
  logic filter_q;  // range filter: a filtered range walk
  axl_mnt_range_t range_q;  // bounds of the last filtered range walk started
  logic [PartW-1:0] part_q;  // partition
  logic [MaxWays-1:0] mask_q;  // ways walked
  logic barrier_q;  // the command ends with SYNCs
  logic [BankIdxW-1:0] sync_bank_d;
  logic [BankIdxW-1:0] sync_bank_q;  // bank of the next SYNC
  logic at_last;  // the next line request is the command's last
  logic issue;  // a request enters the output register
  logic out_ready;  // output register has room
  logic credit_ok;  // the request's bank has a free slot
  logic [BankIdxW-1:0] req_bank;  // bank of the next request
  logic drained;  // every request of the walked context answered

  assign start = (state_q == AXL_MW_IDLE) && head_valid && !ctx_valid_q[walk_ctx_q];
  assign at_last = (pos_q == last_q);
  assign issue = ((state_q == AXL_MW_LINES) || (state_q == AXL_MW_SYNC)) && credit_ok && out_ready;
  assign drained = (ctx_cnt_q[walk_ctx_q] == '0);
  assign walk_end = (start && head.empty && !head.barrier) ||
      (issue && (state_q == AXL_MW_LINES) && at_last && !barrier_q) ||
      (issue && (state_q == AXL_MW_SYNC) && (sync_bank_q == BankLast));

  // Position after pos_q: the next line of a range; in a walk of the cache the next set and
  // bank, or, after the last set and bank of a way, the first set and bank of the next way of
  // the mask (the walk ends at the highest way of the mask, so a next way always exists here).
  logic [WayW-1:0] cur_way;  // way field of the position

  assign cur_way = WayW'((pos_q >> SetBankW) & WayMask);

  always_comb begin : p_pos_next
    logic [MaxWays-1:0] above;  // ways of the mask above the current one
    above = mask_q & ~((WayTwo << cur_way) - WayOne);
    if (setway_q && ((pos_q & SetBankMask) == SetBankMask)) begin
      pos_next = walk_index('0, '0, low_way(above));
    end else begin
      pos_next = pos_q + PosOne;
    end
  end

  always_comb begin : p_walk
    state_d     = state_q;
    pos_d       = pos_q;
    sync_bank_d = sync_bank_q;
    walk_ctx_d  = walk_ctx_q;
    case (state_q)
      AXL_MW_IDLE: begin
        if (start) begin
          // A filtered walk covers every walk index; its first and last fields are the range.
          pos_d = head.filter ? '0 : head.first;
          if (!head.empty) state_d = AXL_MW_LINES;
          else if (head.barrier) state_d = AXL_MW_DRAIN;
        end
      end
      AXL_MW_LINES: begin
        if (issue) begin
          pos_d = pos_next;
          if (at_last) state_d = barrier_q ? AXL_MW_DRAIN : AXL_MW_IDLE;
        end
      end
      AXL_MW_DRAIN: begin
        // A bank orders requests by line only: the SYNCs go once every line request of the
        // command is answered (performed), so no replayed line request can follow its SYNC.
        sync_bank_d = '0;
        if (drained) state_d = AXL_MW_SYNC;
      end
      AXL_MW_SYNC: begin
        if (issue) begin
          sync_bank_d = sync_bank_q + BankOne;
          if (sync_bank_q == BankLast) state_d = AXL_MW_IDLE;
        end
      end
      default: state_d = AXL_MW_IDLE;
    endcase
    if (walk_end) walk_ctx_d = walk_ctx_q + CtxOne;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_walk_ff
    if (!rst_ni) begin
      state_q     <= AXL_MW_IDLE;
      walk_ctx_q  <= '0;
      sync_bank_q <= '0;
    end else begin
      state_q     <= state_d;
      walk_ctx_q  <= walk_ctx_d;
      sync_bank_q <= sync_bank_d;
    end
  end

  // The position advances on every line issue; the command fields load with the command.
  always_ff @(posedge clk_i) begin : p_pos_ff
    if (start || issue) pos_q <= pos_d;
  end

  always_ff @(posedge clk_i) begin : p_cmd_ff
    if (start) begin
      last_q       <= head.filter ? WalkLast : head.last;
      op_q         <= head.op;
      setway_q     <= head.setway;
      filter_q     <= head.filter;
      part_match_q <= head.part_match;
      part_q       <= head.part;
      mask_q       <= head.way_mask;
      barrier_q    <= head.barrier;
    end
  end

  // Range register. It is loaded only when a filtered walk starts: every line request of the
  // previous filtered walk was answered before that walk's SYNCs, which precede this start, so
  // no request that a bank filters with the old range is outstanding (a_range_stable). It leaves
  // the engine to every bank, so it is reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_range_ff
    if (!rst_ni) begin
      range_q <= '0;
    end else if (start && head.filter) begin
      range_q <= '{line_lo: head.first, line_hi: head.last};
    end
  end

  assign mnt_range_o = range_q;

  // Bank of the next request: a SYNC names it, a walk of the cache has it in the low bits of the
  // walk index, a range line goes where the crossbar's hash sends it.
  if (NumBanks > 1) begin : gen_req_bank
    // Bits of the record-width bank above the configuration's bank count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BankW-1:0] hashed;  // bank of a range line
    /* verilator lint_on UNUSEDSIGNAL */
    assign hashed = bank_hash(pos_q, csr_i.hash_mask, BankSelW);
    assign req_bank = (state_q == AXL_MW_SYNC) ? sync_bank_q :
        (setway_q ? BankIdxW'(pos_q & BankMask) : hashed[BankIdxW-1:0]);
  end else begin : gen_one_bank
    assign req_bank = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Credits and tag slots, per bank
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0][MntBankCredits-1:0] slot_free_d;
  logic [NumBanks-1:0][MntBankCredits-1:0] slot_free_q;  // slots without a request outstanding
  logic [NumBanks-1:0][MntSlotW-1:0] bank_slot;  // lowest free slot of each bank
  logic [NumBanks-1:0] bank_any;  // each bank has a free slot
  logic [NumBanks-1:0][MntBankCredits-1:0][MntCtxW-1:0] slot_ctx_q;  // context of each request
  logic [MntSlotW-1:0] slot_idx;  // slot of the next request
  logic rsp_v_q;  // registered response
  logic [ReqTagW-1:0] rsp_tag_q;
  axl_resp_e rsp_resp_q;
  logic [BankIdxW-1:0] rsp_bank;  // bank of the response's slot
  logic [MntSlotW-1:0] rsp_slot;  // its slot
  logic [MntCtxW-1:0] rsp_ctx;  // context of the response

  for (genvar k = 0; k < NumBanks; k++) begin : gen_bank_slot
    axl_prio_enc #(
        .N(MntBankCredits)
    ) u_slot (
        .in_i   (slot_free_q[k]),
        .idx_o  (bank_slot[k]),
        .valid_o(bank_any[k])
    );
  end

  assign slot_idx    = bank_slot[req_bank];
  assign credit_ok   = bank_any[req_bank];
  assign rsp_ready_o = 1'b1;
  assign rsp_bank    = BankIdxW'(rsp_tag_q[MntSlotW+:BankW]);
  assign rsp_slot    = rsp_tag_q[MntSlotW-1:0];
  assign rsp_ctx     = slot_ctx_q[rsp_bank][rsp_slot];

  // An issue takes a free slot and a response frees a busy one, so they never meet in a slot.
  always_comb begin : p_slot
    slot_free_d = slot_free_q;
    if (issue) slot_free_d[req_bank][slot_idx] = 1'b0;
    if (rsp_v_q) slot_free_d[rsp_bank][rsp_slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_credit_ff
    if (!rst_ni) begin
      slot_free_q <= '1;
      rsp_v_q     <= 1'b0;
    end else begin
      slot_free_q <= slot_free_d;
      rsp_v_q     <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_rsp_ff
    if (rsp_valid_i) begin
      rsp_tag_q  <= rsp_i.tag;
      rsp_resp_q <= rsp_i.resp;
    end
  end

  always_ff @(posedge clk_i) begin : p_slot_ctx_ff
    if (issue) slot_ctx_q[req_bank][slot_idx] <= walk_ctx_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Context state and completion
  // ---------------------------------------------------------------------------------------------
  assign retire = ctx_valid_q[ret_ctx_q] && ctx_walked_q[ret_ctx_q] && (ctx_cnt_q[ret_ctx_q] == '0);

  // Start needs a free context and retire a valid one, so they never name the same context;
  // a walked context is never the one being issued from.
  always_comb begin : p_ctx_state
    ctx_valid_d  = ctx_valid_q;
    ctx_walked_d = ctx_walked_q;
    ret_ctx_d    = ret_ctx_q;
    if (start) ctx_valid_d[walk_ctx_q] = 1'b1;
    if (walk_end) ctx_walked_d[walk_ctx_q] = 1'b1;
    if (start && !walk_end) ctx_walked_d[walk_ctx_q] = 1'b0;
    if (retire) begin
      ctx_valid_d[ret_ctx_q] = 1'b0;
      ret_ctx_d              = ret_ctx_q + CtxOne;
    end
  end

  for (genvar c = 0; c < MntCtxs; c++) begin : gen_ctx_cnt
    logic inc;  // a request of this context is issued
    logic dec;  // a response of this context is accounted
    logic err;  // that response is the first error of the command
    assign inc = issue && (walk_ctx_q == MntCtxW'(unsigned'(c)));
    assign dec = rsp_v_q && (rsp_ctx == MntCtxW'(unsigned'(c)));
    assign err = dec && ((rsp_resp_q == AXL_RESP_SLVERR) || (rsp_resp_q == AXL_RESP_DECERR)) &&
        (ctx_status_q[c] == AXL_RESP_OKAY);
    assign ctx_cnt_d[c] = ctx_cnt_q[c] + (inc ? CntOne : '0) - (dec ? CntOne : '0);
    assign ctx_status_d[c] = (start && (walk_ctx_q == MntCtxW'(unsigned'(c)))) ? AXL_RESP_OKAY :
        (err ? rsp_resp_q : ctx_status_q[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctx_ff
    if (!rst_ni) begin
      ctx_valid_q  <= '0;
      ctx_walked_q <= '0;
      ctx_cnt_q    <= '0;
      for (int unsigned c = 0; c < MntCtxs; c++) ctx_status_q[c] <= AXL_RESP_OKAY;
      ret_ctx_q <= '0;
      done_q    <= 1'b0;
      status_q  <= AXL_RESP_OKAY;
    end else begin
      ctx_valid_q  <= ctx_valid_d;
      ctx_walked_q <= ctx_walked_d;
      ctx_cnt_q    <= ctx_cnt_d;
      ctx_status_q <= ctx_status_d;
      ret_ctx_q    <= ret_ctx_d;
      done_q       <= retire;
      status_q     <= retire ? ctx_status_q[ret_ctx_q] : AXL_RESP_OKAY;
    end
  end

  assign done_o   = done_q;
  assign status_o = '{resp: status_q};
  // The queue count, the contexts and the done pulse are flops; a command is counted in one of
  // them from the cycle after it is taken until the cycle of its done_o pulse.
  assign busy_o   = head_valid || (ctx_valid_q != '0) || done_q;

  // ---------------------------------------------------------------------------------------------
  // Output register and request record
  // ---------------------------------------------------------------------------------------------
  axl_mnt_issue_t iss_d;
  axl_mnt_issue_t iss;  // request in the output register

  always_comb begin : p_iss
    iss_d                         = '0;
    iss_d.op                      = (state_q == AXL_MW_SYNC) ? AXL_OP_SYNC : op_q;
    iss_d.setway                  = setway_q && (state_q != AXL_MW_SYNC);
    iss_d.sync                    = (state_q == AXL_MW_SYNC);
    iss_d.part_match              = part_match_q && (state_q != AXL_MW_SYNC);
    iss_d.range_match             = filter_q && (state_q != AXL_MW_SYNC);
    iss_d.part                    = part_q;
    iss_d.bank[BankIdxW-1:0]      = sync_bank_q;
    iss_d.pos                     = pos_q;
    iss_d.tag[MntSlotW+:BankIdxW] = req_bank;
    iss_d.tag[MntSlotW-1:0]       = slot_idx;
  end

  axl_spill_reg #(
      .Width($bits(axl_mnt_issue_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (issue),
      .in_ready_o (out_ready),
      .in_data_i  (iss_d),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (iss)
  );

  // A range request is a line address, hashed to its bank by the crossbar. A set/way request
  // names its bank and way, and carries the set (with the bank bits below it) where the bank
  // reads the set index of an address. A SYNC names its bank and carries no address.
  always_comb begin : p_req
    req_o             = '0;
    req_o.op          = iss.op;
    req_o.src         = AXL_SRC_MAINT;
    req_o.tag         = iss.tag;
    req_o.part        = iss.part;
    req_o.pf_hint     = AXL_PF_NONE;
    req_o.setway      = iss.setway;
    req_o.part_match  = iss.part_match;
    req_o.range_match = iss.range_match;
    req_o.bank_valid  = iss.setway || iss.sync;
    if (iss.sync) begin
      req_o.bank = iss.bank;
      req_o.part = '0;
    end else if (iss.setway) begin
      req_o.addr = {(iss.pos & SetBankMask), OffW'(0)};
      req_o.bank = BankW'(iss.pos & BankMask);
      req_o.way  = WayW'((iss.pos >> SetBankW) & WayMask);
    end else begin
      req_o.addr = {iss.pos, OffW'(0)};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_walk, NumLines == (32'd1 << WalkW),
                  "banks, sets and ways must be powers of two covering every line")
  `AXL_ELAB_CHECK(gen_chk_walk_w, WalkW <= LineAddrW, "walk index wider than a line address")
  `AXL_ELAB_CHECK(gen_chk_tag, (MntSlotW + BankW) == ReqTagW,
                  "request tag must hold the bank and the credit slot")
  `AXL_ELAB_CHECK(gen_chk_slots, MntBankCredits == (1 << MntSlotW),
                  "MntBankCredits must be 2^MntSlotW")
  `AXL_ELAB_CHECK(gen_chk_ctxs, MntCtxs == (1 << MntCtxW), "MntCtxs must be 2^MntCtxW")
  `AXL_ELAB_CHECK(gen_chk_cnt, (1 << MntCntW) > NumCredits, "MntCntW too narrow")
  `AXL_ELAB_CHECK(gen_chk_record,
                  (Cfg.NumBanks <= MaxBanks) && (Cfg.NumWays <= MaxWays) && (SetW <= 16),
                  "bank, way or set index wider than the command record")

`ifndef AXL_ASSERT_OFF
  logic [31:0] outstanding;  // requests outstanding, summed over contexts
  logic [31:0] busy_slots;  // slots without a free bit
  logic [31:0] cmds_q;  // commands taken and not yet completed
  logic [31:0] lines_q;  // line requests of the command being walked
  logic setway_legal;  // set/way operands inside the geometry
  logic rsp_kind_ok;  // response of a maintenance request
  logic scope_legal;  // a defined scope
  logic walk_in_bounds;  // a walk of the cache stays inside its command and its mask
  logic [31:0] filt_out_q;  // requests with range_match issued and not yet answered
  logic [NumBanks-1:0][MntBankCredits-1:0] slot_filt_q;  // slot holds such a request
  logic issue_filt;  // a request with range_match enters the output register
  logic rsp_filt;  // the registered response answers one
  logic [LineAddrW-1:0] head_span;  // lines of the head's range minus one

  assign issue_filt = issue && iss_d.range_match;
  assign rsp_filt = rsp_v_q && slot_filt_q[rsp_bank][rsp_slot];
  assign head_span = head.last - head.first;

  assign walk_in_bounds = (pos_q <= last_q) && (last_q <= WalkLast) && mask_q[cur_way];

  assign setway_legal = (32'(cmd_i.bank) < Cfg.NumBanks) && (32'(cmd_i.way) < Cfg.NumWays) &&
      (32'(cmd_i.set) < cfg_sets(
      Cfg
  ));
  assign rsp_kind_ok = (rsp_i.src == AXL_SRC_MAINT) && ((rsp_i.op == AXL_OP_CLEAN) ||
      (rsp_i.op == AXL_OP_INVAL) || (rsp_i.op == AXL_OP_CLEAN_INVAL) ||
      (rsp_i.op == AXL_OP_SYNC));
  assign scope_legal = (cmd_i.scope == AXL_MNT_BY_RANGE) || (cmd_i.scope == AXL_MNT_BY_SETWAY) ||
      (cmd_i.scope == AXL_MNT_BY_PART) || (cmd_i.scope == AXL_MNT_ALL) ||
      (cmd_i.scope == AXL_MNT_BY_WAYS) || (cmd_i.scope == AXL_MNT_SYNC);

  always_comb begin : p_chk_sum
    outstanding = '0;
    busy_slots  = '0;
    for (int unsigned c = 0; c < MntCtxs; c++) begin
      outstanding = outstanding + 32'(ctx_cnt_q[c]);
    end
    for (int unsigned k = 0; k < NumBanks; k++) begin
      for (int unsigned s = 0; s < MntBankCredits; s++) begin
        busy_slots = busy_slots + 32'(!slot_free_q[k][s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_cmds
    if (!rst_ni) begin
      cmds_q     <= '0;
      lines_q    <= '0;
      filt_out_q <= '0;
    end else begin
      cmds_q <= cmds_q + 32'(cmd_valid_i && cmd_ready_o) - 32'(done_o);
      filt_out_q <= filt_out_q + 32'(issue_filt) - 32'(rsp_filt);
      if (start) begin
        lines_q <= '0;
      end else if (issue && (state_q == AXL_MW_LINES)) begin
        lines_q <= lines_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_filt
    if (!rst_ni) begin
      slot_filt_q <= '0;
    end else begin
      if (rsp_v_q) slot_filt_q[rsp_bank][rsp_slot] <= 1'b0;
      if (issue) slot_filt_q[req_bank][slot_idx] <= iss_d.range_match;
    end
  end
`endif

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  // Commands from the register block
  `AXL_ASSERT_HANDSHAKE(a_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i)
  `AXL_ASSERT(a_cmd_op, cmd_valid_i && (cmd_i.scope != AXL_MNT_SYNC) |-> (cmd_i.op != AXL_MNT_RSVD))
  `AXL_ASSERT(a_cmd_scope, cmd_valid_i |-> scope_legal)
  `AXL_ASSERT(a_cmd_setway_range,
              cmd_valid_i && (cmd_i.scope == AXL_MNT_BY_SETWAY) |-> setway_legal)
  `AXL_ASSERT(a_cmd_part_range,
              cmd_valid_i && (cmd_i.scope == AXL_MNT_BY_PART) |-> (32'(cmd_i.part) < Cfg.NumParts))
  `AXL_ASSERT(a_queue_bound, 32'(queue_count) <= MaintQueueDepth)
  // Every command with line requests ends with the barrier (set/way commands included).
  `AXL_ASSERT(a_lines_barrier, cmd_valid_i && !cmd_entry.empty |-> cmd_entry.barrier)
  // Credits: per bank, consistent with the per-context counts
  `AXL_ASSERT(a_credit_bound, busy_slots <= NumCredits)
  `AXL_ASSERT(a_credit_ctx, outstanding == busy_slots)
  `AXL_ASSERT_NEVER(a_issue_no_credit, issue && !slot_free_q[req_bank][slot_idx])
  // Every response matches an outstanding request of a live context
  `AXL_ASSERT(a_rsp_slot_busy, rsp_v_q |-> !slot_free_q[rsp_bank][rsp_slot])
  `AXL_ASSERT(a_rsp_ctx_live, rsp_v_q |-> ctx_valid_q[rsp_ctx] && (ctx_cnt_q[rsp_ctx] != '0))
  `AXL_ASSERT(a_rsp_kind, rsp_valid_i |-> rsp_kind_ok)
  `AXL_ASSERT(a_rsp_bank, rsp_valid_i |-> (32'(rsp_i.tag[MntSlotW+:BankW]) < NumBanks))
  // Walk, barrier and completion
  `AXL_ASSERT(a_walk_ctx,
              (state_q != AXL_MW_IDLE) |-> ctx_valid_q[walk_ctx_q] && !ctx_walked_q[walk_ctx_q])
  `AXL_ASSERT(a_retire_walked, retire |-> !((state_q != AXL_MW_IDLE) && (walk_ctx_q == ret_ctx_q)))
  // Range filter: the range register changes only with no filtered request outstanding
  `AXL_ASSERT(a_range_stable, start && head.filter |-> (filt_out_q == '0))
  `AXL_ASSERT(a_range_match_setway,
              req_valid_o && req_o.range_match |-> req_o.setway && (req_o.op != AXL_OP_SYNC))
  `AXL_ASSERT(a_range_walk,
              start && head.filter |-> !head.empty && head.setway && ((head_span >> WalkW) != '0))
  `AXL_ASSERT(a_range_by_line,
              start && !head.setway && !head.empty |-> ((head_span >> WalkW) == '0))
  `AXL_ASSERT(a_walk_len, issue && (state_q == AXL_MW_LINES) && setway_q |-> (lines_q < NumLines))
  `AXL_ASSERT(a_walk_bound, (state_q == AXL_MW_LINES) && setway_q |-> walk_in_bounds)
  `AXL_ASSERT(a_sync_drained, issue && (state_q == AXL_MW_SYNC) && (sync_bank_q == '0) |-> drained)
  `AXL_ASSERT(a_busy_cmds, busy_o == (cmds_q != '0))
  `AXL_ASSERT(a_busy_queue, (queue_count != '0) |-> busy_o)
  `AXL_ASSERT(a_done_busy, done_o |-> busy_o)
  `AXL_ASSERT(a_status_done, !done_o |-> (status_o.resp == AXL_RESP_OKAY))
  `AXL_ASSERT(a_rsp_ready, rsp_ready_o)
  // Request output
  `AXL_ASSERT_HANDSHAKE(a_req_stable, req_valid_o, req_ready_i, req_o)
  `AXL_ASSERT_KNOWN(a_known_ctrl, {cmd_ready_o, done_o, busy_o, req_valid_o, rsp_ready_o})
  `AXL_ASSERT_KNOWN(a_known_req, req_valid_o ? req_o : '0)
  `AXL_ASSERT_KNOWN(a_known_status, done_o ? status_o : '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
