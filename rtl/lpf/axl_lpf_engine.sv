// One list engine: commands and state, the entry ring, match stages E1 and E2, record, prefetch
// candidate and slots, and the choice of the engine's next request (doc/lpf.rst).
//
// Commands are registered with their configuration checks and act one cycle later. Events come
// from the intake (E1); E1 compares the event's entry value with every ring entry as the ring is
// written in that cycle; E2 takes the first match among the next unmatched entry (m) and the
// seven after it, moves m and the issue pointer, and records the entry. The prefetch candidate
// is the ring entry at the issue pointer, reloaded the cycle after the pointer moves. The engine
// offers one request at a time to the unit (list write, else list read, else prefetch) and
// updates its state when the unit grants it. Latency: E2 acts two cycles after the intake's
// output register takes an event; a prefetch made possible by E2 is offered two cycles later.
// Handshakes: cmd_valid_i strobe; req_valid_o/gnt_i (grant in the cycle of the offer); the
// unit's answers to this engine always taken.
`include "axl_assert.svh"

module axl_lpf_engine #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumBanks = Cfg.NumBanks,  // banks
    localparam int unsigned NumWays = Cfg.NumWays,  // ways
    localparam int unsigned WayCntW = $clog2(NumWays + 1)  // width of a way count
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Registers
    input axl_lpf_pkg::axl_lpf_cfg_t cfg_i,  // configuration of the engine
    input logic cmd_valid_i,  // command strobe
    input axl_lpf_pkg::axl_lpf_cmd_t cmd_i,  // command
    output axl_lpf_pkg::axl_lpf_status_t status_o,  // status, from flops
    output axl_lpf_pkg::axl_lpf_pmu_t pmu_o,  // PMU strobes decided here (not the handshakes)
    input axl_pkg::axl_csr_t csr_i,  // hash_mask and spm_base are read
    input logic [NumWays-1:0][axl_pkg::WayW-1:0] spm_way_i,  // way of scratchpad slot k
    input logic [WayCntW-1:0] spm_num_ways_i,  // number of scratchpad ways
    // Bank events
    input logic [NumBanks-1:0] evt_valid_i,  // event strobe per bank
    input axl_lpf_pkg::axl_lpf_event_t [NumBanks-1:0] evt_i,  // event per bank
    // Request offer
    input logic [NumBanks-1:0] credit_ok_i,  // a prefetch may go to bank k (credit rule)
    output logic req_valid_o,  // a request is offered
    output axl_lpf_pkg::axl_lpf_req_t req_o,  // the request
    input logic gnt_i,  // the unit takes it in this cycle
    output logic [axl_pkg::LineBits-1:0] wr_data_o,  // data of the list write taken last
    // Answers to this engine
    input logic rsp_valid_i,  // an answer with this engine's tag
    input axl_pkg::axl_rsp_t rsp_i,  // the answer
    output logic [axl_lpf_pkg::PfSlots-1:0][axl_pkg::BankW-1:0] slot_bank_o  // bank per slot
);

  import axl_pkg::*;
  import axl_lpf_pkg::*;

  localparam int unsigned RingW = $clog2(RingEntries);  // ring index width
  localparam int unsigned PtrW = RingW + 1;  // ring pointer width, with a wrap bit
  localparam int unsigned WinW = $clog2(MatchWindow);
  localparam int unsigned SlotIdxW = $clog2(PfSlots);
  localparam int unsigned SpmW = $clog2(Cfg.CacheBytes);  // scratchpad window offset bits
  localparam int unsigned SpmSlotLo = $clog2(Cfg.CacheBytes / (LineBytes * NumWays));
  localparam int unsigned WaySelW = cfg_way_w(Cfg);
  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned BankIdxW = idx_w(NumBanks);
  localparam logic [PtrW-1:0] WindowCnt = PtrW'(MatchWindow);
  localparam logic [PtrW-1:0] RingCnt = PtrW'(RingEntries);
  localparam logic [PtrW-1:0] PtrOne = 1;
  localparam logic [RecCountW-1:0] RecOne = 1;
  localparam logic [LineAddrW:0] LastOne = 1;
  localparam logic [BankW-1:0] BankMask = BankW'((1 << BankSelW) - 1);  // bank-select bits
  localparam int unsigned SpmTagW = AddrW - SpmW;  // address bits above the scratchpad window

  // ---------------------------------------------------------------------------------------------
  // Command stage: the command and its configuration checks, registered
  // ---------------------------------------------------------------------------------------------
  logic            cmd_q_valid;
  axl_lpf_cmd_t    cmd_q;
  axl_lpf_refuse_e chk_d;
  axl_lpf_refuse_e chk_q;

  // Checks of one list buffer: length, alignment, span (scratchpad edge, end of the map).
  function automatic axl_lpf_refuse_e buf_check(axl_lpf_buf_t b, logic [SpmTagW-1:0] spm_tag,
                                                logic [ListLenW-1:0] pos, logic pos_le);
    logic [LineAddrW:0] last;
    logic first_in;
    logic last_in;
    axl_lpf_refuse_e r;
    last = {1'b0, b.base[AddrW-1:OffW]} + (LineAddrW + 1)'(b.len) - LastOne;
    first_in = (b.base[AddrW-1:SpmW] == spm_tag);
    last_in = (last[LineAddrW-1:SpmW-OffW] == spm_tag);
    r = LPF_REF_NONE;
    if ((b.len == '0) || (pos_le ? (pos > b.len) : (pos >= b.len))) begin
      r = LPF_REF_LEN;
    end else if (b.base[OffW-1:0] != '0) begin
      r = LPF_REF_ALIGN;
    end else if (last[LineAddrW] || (first_in != last_in)) begin
      r = LPF_REF_SPAN;
    end
    return r;
  endfunction

  always_comb begin : p_chk
    logic play;
    logic rec;
    logic rec_sel;
    logic restore;
    axl_lpf_refuse_e play_r;
    axl_lpf_refuse_e rec_r;
    restore = (cmd_i.op == LPF_CMD_RESTORE);
    play = (cmd_i.mode == LPF_MODE_REPLAY) || (cmd_i.mode == LPF_MODE_REPLAY_RECORD);
    rec = (cmd_i.mode == LPF_MODE_RECORD) || (cmd_i.mode == LPF_MODE_REPLAY_RECORD);
    rec_sel = (cmd_i.mode == LPF_MODE_REPLAY_RECORD) ? !cmd_i.sel : cmd_i.sel;
    play_r = buf_check(cfg_i.lbuf[cmd_i.sel], csr_i.spm_base[AddrW-1:SpmW],
                       restore ? cmd_i.play_line : '0, 1'b0);
    rec_r = buf_check(cfg_i.lbuf[rec_sel], csr_i.spm_base[AddrW-1:SpmW],
                      restore ? cmd_i.rec_line : '0, 1'b1);
    chk_d = LPF_REF_NONE;
    if (cmd_i.mode == LPF_MODE_RSVD) begin
      chk_d = LPF_REF_MODE;
    end else if (32'(cfg_i.port) >= Cfg.NumPorts) begin
      chk_d = LPF_REF_PORT;
    end else if ((cfg_i.win_hi < cfg_i.win_lo) ||
                 ((cfg_i.win_hi - cfg_i.win_lo) >= PageW'(WinMaxPages))) begin
      chk_d = LPF_REF_WINDOW;
    end else if (play && (play_r != LPF_REF_NONE)) begin
      chk_d = play_r;
    end else if (rec && (rec_r != LPF_REF_NONE)) begin
      chk_d = rec_r;
    end
  end

  // A command waits in its register until every event strobed up to its own strobe cycle (its
  // generation, cmd_gen_q) has passed E2; it acts in the cycle it finds none left (cmd_act). A
  // command strobe while another one waits is refused (cmd_busy_ref).
  logic cmd_in;  // a command enters the register
  logic cmd_act;  // the registered command is taken or refused in this cycle
  logic cmd_busy_ref;  // a command strobe found the register occupied
  logic gen_q;  // command generation of this cycle's events
  logic cmd_gen_q;  // generation of the events before the registered command
  logic [1:0][OccW-1:0] occ_q;  // events between strobe and the end of E2, per generation
  logic [1:0][OccW-1:0] occ_d;
  logic [BankW:0] evt_in_n;
  logic [1:0][BankW:0] evt_drop_n;

  assign cmd_act = cmd_q_valid && (occ_q[cmd_gen_q] == '0);
  // A PAUSE or STOP that waits for its events already holds new prefetches and list reads.
  logic issue_hold;
  assign cmd_in = cmd_valid_i && (cmd_i.op != LPF_CMD_NONE) && (!cmd_q_valid || cmd_act);
  assign cmd_busy_ref = cmd_valid_i && (cmd_i.op != LPF_CMD_NONE) && cmd_q_valid && !cmd_act;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cmd_valid
    if (!rst_ni) begin
      cmd_q_valid <= 1'b0;
      gen_q <= 1'b0;
      cmd_gen_q <= 1'b0;
      occ_q <= '0;
    end else begin
      if (cmd_in) begin
        cmd_q_valid <= 1'b1;
        cmd_gen_q <= gen_q;
        gen_q <= !gen_q;
      end else if (cmd_act) begin
        cmd_q_valid <= 1'b0;
      end
      occ_q <= occ_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_cmd_data
    if (cmd_in) begin
      cmd_q <= cmd_i;
      chk_q <= chk_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  axl_lpf_state_e state_d, state_q;
  axl_lpf_mode_e mode_q;
  logic sel_q;
  axl_lpf_refuse_e refused_d, refused_q;
  axl_lpf_err_e err_q;
  logic [LineAddrW-1:0] err_line_q;
  logic close_pend_q;  // the open record line is to be closed
  logic close_end_q;  // with the end mark (stop)
  logic clear;  // START or RESTORE taken: restart the read-ahead and the record buffer
  logic start_take;
  logic restore_take;
  logic stop_take;
  logic pause_take;
  logic busy;  // a request of the engine is in flight
  logic pending;  // a closed record line or a close waits
  logic err_valid;  // an error of a list access in this cycle
  axl_lpf_err_e err_kind;
  logic [LineAddrW-1:0] err_line;
  logic play_mode;
  logic rec_mode;
  logic running;

  assign play_mode = (mode_q == LPF_MODE_REPLAY) || (mode_q == LPF_MODE_REPLAY_RECORD);
  assign rec_mode  = (mode_q == LPF_MODE_RECORD) || (mode_q == LPF_MODE_REPLAY_RECORD);
  assign running   = (state_q == LPF_ST_RUN);

  // Which command is taken, and the refusal of the others.
  always_comb begin : p_cmd_take
    logic quiet_ok;
    start_take = 1'b0;
    restore_take = 1'b0;
    stop_take = 1'b0;
    pause_take = 1'b0;
    refused_d = refused_q;
    quiet_ok = !busy && ((state_q == LPF_ST_IDLE) || (state_q == LPF_ST_ERROR));
    if (cmd_busy_ref) refused_d = LPF_REF_STATE;
    if (cmd_act) begin
      refused_d = LPF_REF_NONE;
      case (cmd_q.op)
        LPF_CMD_START: begin
          if (!quiet_ok) refused_d = LPF_REF_STATE;
          else if (chk_q != LPF_REF_NONE) refused_d = chk_q;
          else start_take = 1'b1;
        end
        LPF_CMD_RESTORE: begin
          if (!(quiet_ok || (state_q == LPF_ST_PAUSED))) refused_d = LPF_REF_STATE;
          else if (chk_q != LPF_REF_NONE) refused_d = chk_q;
          else restore_take = 1'b1;
        end
        LPF_CMD_STOP: begin
          if ((state_q == LPF_ST_RUN) || (state_q == LPF_ST_PAUSED)) stop_take = 1'b1;
          else if (state_q != LPF_ST_IDLE) refused_d = LPF_REF_STATE;
        end
        LPF_CMD_PAUSE: begin
          if (state_q == LPF_ST_RUN) pause_take = 1'b1;
          else refused_d = LPF_REF_STATE;
        end
        LPF_CMD_RESUME: begin
          if (state_q != LPF_ST_PAUSED) refused_d = LPF_REF_STATE;
        end
        LPF_CMD_NONE: ;
        default: refused_d = LPF_REF_STATE;
      endcase
    end
  end

  assign clear = start_take || restore_take;

  always_comb begin : p_state_d
    state_d = state_q;
    case (state_q)
      LPF_ST_IDLE, LPF_ST_ERROR: begin
        if (start_take) state_d = LPF_ST_RUN;
        else if (restore_take) state_d = LPF_ST_PAUSED;
      end
      LPF_ST_RUN: begin
        if (stop_take) state_d = LPF_ST_STOPPING;
        else if (pause_take) state_d = LPF_ST_PAUSING;
      end
      LPF_ST_PAUSING: begin
        if (!busy && !pending) state_d = LPF_ST_PAUSED;
      end
      LPF_ST_PAUSED: begin
        if (stop_take) state_d = LPF_ST_STOPPING;
        else if (restore_take) state_d = LPF_ST_PAUSED;
        else if (cmd_act && (cmd_q.op == LPF_CMD_RESUME)) state_d = LPF_ST_RUN;
      end
      LPF_ST_STOPPING: begin
        if (!busy && !pending) state_d = LPF_ST_IDLE;
      end
      default: state_d = LPF_ST_IDLE;
    endcase
    if (err_valid && (state_q != LPF_ST_IDLE) && !clear) state_d = LPF_ST_ERROR;
  end

  // ---------------------------------------------------------------------------------------------
  // Entry ring, read-ahead and record buffer
  // ---------------------------------------------------------------------------------------------
  axl_lpf_ring_t [RingEntries-1:0] ring_q;
  logic [RingEntries-1:0] vld_q;
  logic [RingEntries-1:0] vld_d;
  logic [PtrW-1:0] m_q, m_d;  // match pointer: next unmatched entry
  logic [PtrW-1:0] i_q, i_d;  // issue pointer: next entry to prefetch
  logic [PtrW-1:0] tail_q;  // next ring position to write
  logic [PtrW-1:0] count;  // entries in the ring
  logic [RingEntries-1:0] push_we;  // ring position written in this cycle
  logic [RingEntries-1:0] pop;  // ring positions passed by the match pointer in this cycle
  logic push_valid;
  logic push_ready;
  axl_lpf_ring_t push;

  logic play_buf_sel;
  logic rec_buf_sel;
  logic rd_valid;
  logic [LineAddrW-1:0] rd_line;
  logic rd_slot;
  logic rd_gnt;
  logic rd_err_valid;
  axl_lpf_err_e rd_err;
  logic [LineAddrW-1:0] rd_err_line;
  logic rd_done;
  logic [ListLenW-1:0] rd_next_line;
  logic [SlotW-1:0] rd_next_slot;
  logic rd_busy;
  logic rd_unpack;
  logic rsp_rd;
  logic rsp_wr;
  logic rsp_pf;

  assign count = tail_q - m_q;
  assign push_ready = (count != RingCnt);
  assign play_buf_sel = clear ? cmd_q.sel : sel_q;
  assign rec_buf_sel = (clear ? (cmd_q.mode == LPF_MODE_REPLAY_RECORD) :
                        (mode_q == LPF_MODE_REPLAY_RECORD)) ? !play_buf_sel : play_buf_sel;
  assign rsp_rd = rsp_valid_i && ((rsp_i.op == AXL_OP_READ) || (rsp_i.op == AXL_OP_SPM_READ));
  assign rsp_wr = rsp_valid_i && ((rsp_i.op == AXL_OP_WRITE) || (rsp_i.op == AXL_OP_SPM_WRITE));
  assign rsp_pf = rsp_valid_i && (rsp_i.op == AXL_OP_PREFETCH);

  axl_lpf_rdbuf #(
      .Cfg(Cfg)
  ) u_rdbuf (
      .clk_i       (clk_i),
      .test_mode_i (test_mode_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .start_line_i(restore_take ? cmd_q.play_line : '0),
      .start_slot_i(restore_take ? cmd_q.play_slot : '0),
      .buf_i       (cfg_i.lbuf[play_buf_sel]),
      .run_i       (running && play_mode && !issue_hold),
      .win_lo_i    (cfg_i.win_lo),
      .csr_i       (csr_i),
      .rd_valid_o  (rd_valid),
      .rd_line_o   (rd_line),
      .rd_slot_o   (rd_slot),
      .rd_gnt_i    (rd_gnt),
      .rsp_valid_i (rsp_rd),
      .rsp_slot_i  (rsp_i.tag[0]),
      .rsp_i       (rsp_i),
      .err_valid_o (rd_err_valid),
      .err_o       (rd_err),
      .err_line_o  (rd_err_line),
      .push_valid_o(push_valid),
      .push_ready_i(push_ready),
      .push_o      (push),
      .done_o      (rd_done),
      .next_line_o (rd_next_line),
      .next_slot_o (rd_next_slot),
      .busy_o      (rd_busy),
      .unpack_o    (rd_unpack)
  );

  logic rec_valid;
  logic rec_ready;
  logic rec_strobe;
  logic close_ready;
  logic wr_valid;
  logic [LineAddrW-1:0] wr_line;
  logic wr_slot;
  logic wr_gnt;
  logic wr_err_valid;
  logic [LineAddrW-1:0] wr_err_line;
  logic rec_ovf;
  logic [ListLenW-1:0] rec_line;
  logic wr_busy;
  logic wr_inflight;
  axl_lpf_evt_t e2_q;

  axl_lpf_wrbuf u_wrbuf (
      .clk_i        (clk_i),
      .test_mode_i  (test_mode_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .start_line_i (restore_take ? cmd_q.rec_line : '0),
      .buf_i        (cfg_i.lbuf[rec_buf_sel]),
      .entry_valid_i(rec_valid),
      .entry_ready_o(rec_ready),
      .entry_i      (e2_q.value),
      .close_valid_i(close_pend_q && (state_q != LPF_ST_ERROR)),
      .close_end_i  (close_end_q),
      .close_ready_o(close_ready),
      .wr_valid_o   (wr_valid),
      .wr_line_o    (wr_line),
      .wr_tag_o     (wr_slot),
      .wr_gnt_i     (wr_gnt),
      .wr_data_o    (wr_data_o),
      .rsp_valid_i  (rsp_wr),
      .rsp_tag_i    (rsp_i.tag[0]),
      .rsp_err_i    (rsp_i.resp != AXL_RESP_OKAY),
      .err_valid_o  (wr_err_valid),
      .err_line_o   (wr_err_line),
      .rec_o        (rec_strobe),
      .ovf_o        (rec_ovf),
      .rec_line_o   (rec_line),
      .busy_o       (wr_busy),
      .inflight_o   (wr_inflight)
  );

  // ---------------------------------------------------------------------------------------------
  // E1: compare the event with the ring as written in this cycle
  // ---------------------------------------------------------------------------------------------
  logic e1_valid;
  logic e1_ready;
  axl_lpf_evt_t e1;
  logic evt_drop;
  logic e2_valid_q;
  logic e2_adv;  // E2 finishes its event in this cycle
  logic e2_load;
  logic [RingEntries-1:0] v_d, v_q;  // ring positions whose value equals the event's

  axl_lpf_evt #(
      .Cfg(Cfg)
  ) u_evt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .evt_valid_i(evt_valid_i),
      .evt_i      (evt_i),
      .gen_i      (gen_q),
      .hold_i     (cmd_q_valid),
      .hold_gen_i (cmd_gen_q),
      .drop_o     (evt_drop),
      .in_n_o     (evt_in_n),
      .drop_n_o   (evt_drop_n),
      .out_valid_o(e1_valid),
      .out_ready_i(e1_ready),
      .out_o      (e1)
  );

  assign e1_ready = !e2_valid_q || e2_adv;
  assign e2_load  = e1_valid && e1_ready;

  for (genvar j = 0; j < RingEntries; j++) begin : gen_cmp
    logic [EntryW-1:0] value_d;  // the position's value after this cycle's write
    assign value_d = push_we[j] ? push.value : ring_q[j].value;
    assign v_d[j]  = vld_d[j] && (value_d == e1.value);
  end

  // ---------------------------------------------------------------------------------------------
  // E2: first match in the window of MatchWindow entries from m, pointers, record
  // ---------------------------------------------------------------------------------------------
  logic [MatchWindow-1:0] win;  // window positions m .. m+7 that match
  logic [WinW-1:0] k;  // first matching window position
  logic hit;
  logic e2_act;  // the event is taken (RUN)
  logic e2_match;  // it matched
  logic [PtrW-1:0] dist_i;  // i - m: entries already issued beyond m
  logic [PtrW-1:0] kp1;  // k + 1
  logic e2_rec;  // the event is to be recorded
  logic e2_stall;

  always_comb begin : p_win
    for (int unsigned r = 0; r < MatchWindow; r++) begin
      logic [RingW-1:0] pos;
      pos = m_q[RingW-1:0] + RingW'(r);
      win[r] = v_q[pos] && vld_q[pos] && (PtrW'(r) < count);
    end
  end

  axl_prio_enc #(
      .N(MatchWindow)
  ) u_first (
      .in_i   (win),
      .idx_o  (k),
      .valid_o(hit)
  );

  assign e2_act = e2_valid_q && running;

  // Events in flight per generation: in at the strobe, out at a drop or at the end of E2.
  always_comb begin : p_occ_d
    for (int unsigned g = 0; g < 2; g++) begin
      occ_d[g] = occ_q[g] + ((gen_q == 1'(g)) ? OccW'(evt_in_n) : '0) - OccW'(evt_drop_n[g]) -
          OccW'(e2_adv && (e2_q.gen == 1'(g)));
    end
  end
  assign e2_rec = e2_act && rec_mode && !e2_q.write;
  assign e2_stall = e2_rec && !rec_ready;
  assign e2_adv = e2_valid_q && !e2_stall;
  assign rec_valid = e2_rec;
  assign e2_match = e2_act && play_mode && hit && !e2_stall;
  assign dist_i = i_q - m_q;
  assign kp1 = PtrW'(k) + PtrOne;

  // Ring positions passed by the match pointer: m .. m + k.
  for (genvar j = 0; j < RingEntries; j++) begin : gen_pop
    logic [RingW-1:0] rel;  // distance of position j from m
    assign rel = RingW'(unsigned'(j)) - m_q[RingW-1:0];
    assign pop[j] = e2_match && ({1'b0, rel} < kp1);
  end

  always_comb begin : p_push_we
    push_we = '0;
    if (push_valid && push_ready) push_we[tail_q[RingW-1:0]] = 1'b1;
  end

  always_comb begin : p_vld_d
    vld_d = (vld_q | push_we) & ~pop;
    if (clear) vld_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_e2_valid
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else if (e2_load) begin
      e2_valid_q <= 1'b1;
    end else if (e2_adv) begin
      e2_valid_q <= 1'b0;
    end
  end

  // The event and its match vector; while E2 holds, positions written since E1 are dropped
  // from the vector (their compare saw the old value).
  always_ff @(posedge clk_i) begin : p_e2_data
    if (e2_load) begin
      e2_q <= e1;
      v_q  <= v_d;
    end else if (e2_valid_q) begin
      v_q <= v_q & ~push_we;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch candidate, slots and the engine's request
  // ---------------------------------------------------------------------------------------------
  logic [DepthW-1:0] depth;
  logic [EntryW-1:0] cand_value_q;  // the ring entry at the issue pointer
  logic [BankW-1:0] cand_bank_q;
  logic cand_spm_q;
  logic cand_vld_q;
  logic pf_elig;  // the candidate may be prefetched now
  logic pf_skip;  // it is in the scratchpad window: passed without a request
  logic pf_want;
  logic pf_gnt;
  logic [PfSlots-1:0] slot_busy_q;
  logic [PfSlots-1:0][BankW-1:0] slot_bank_q;
  logic [SlotIdxW-1:0] free_idx;
  logic free_valid;
  logic [PartW-1:0] last_part_q;
  logic [PtrW-1:0] i_adv;  // issue pointer after this cycle's issue or skip

  assign depth = (cfg_i.depth > DepthW'(MaxDepth)) ? DepthW'(MaxDepth) : cfg_i.depth;
  assign issue_hold = cmd_q_valid && ((cmd_q.op == LPF_CMD_PAUSE) || (cmd_q.op == LPF_CMD_STOP));
  assign pf_elig = cand_vld_q && running && !issue_hold && play_mode && (dist_i < PtrW'(depth));
  assign pf_skip = pf_elig && cand_spm_q;

  axl_prio_enc #(
      .N(PfSlots)
  ) u_free (
      .in_i   (~slot_busy_q),
      .idx_o  (free_idx),
      .valid_o(free_valid)
  );

  assign pf_want = pf_elig && !cand_spm_q && free_valid && credit_ok_i[cand_bank_q[BankIdxW-1:0]];
  assign i_adv   = i_q + PtrW'(pf_gnt || pf_skip);

  always_comb begin : p_ptr_d
    m_d = m_q;
    i_d = i_adv;
    if (e2_match) begin
      m_d = m_q + kp1;
      if ((i_adv - m_q) < kp1) i_d = m_q + kp1;
    end
    if (clear) begin
      m_d = '0;
      i_d = '0;
    end
  end

  // Scratchpad decode of a list line: window, bank, slot and its way (architecture, "Scratchpad
  // window"); a slot at or beyond the scratchpad ways is an error.
  typedef struct packed {
    logic             in_win;
    logic             slot_ok;
    logic [BankW-1:0] bank;
    logic [WayW-1:0]  way;
  } spm_dec_t;

  function automatic spm_dec_t spm_decode(
      logic [WaySelW-1:0] slot, logic [BankW-1:0] bank_bits, logic [LineAddrW-1:SpmW-OffW] line_hi,
      logic [SpmTagW-1:0] spm_tag, logic [NumWays-1:0][WayW-1:0] way_tab,
      logic [WayCntW-1:0] num_ways);
    spm_dec_t d;
    d.in_win = (line_hi == spm_tag);
    d.slot_ok = (WayCntW'(slot) < num_ways);
    d.way = way_tab[slot];
    d.bank = '0;
    d.bank = bank_bits & BankMask;
    return d;
  endfunction

  spm_dec_t wr_dec;
  spm_dec_t rd_dec;
  logic wr_spm_err;
  logic rd_spm_err;
  logic wr_want;
  logic rd_want;
  logic send_ok;  // list writes may be sent (not after an error)

  assign wr_dec = spm_decode(
      wr_line[SpmSlotLo+:WaySelW],
      wr_line[BankW-1:0],
      wr_line[LineAddrW-1:SpmW-OffW],
      csr_i.spm_base[AddrW-1:SpmW],
      spm_way_i,
      spm_num_ways_i
  );
  assign rd_dec = spm_decode(
      rd_line[SpmSlotLo+:WaySelW],
      rd_line[BankW-1:0],
      rd_line[LineAddrW-1:SpmW-OffW],
      csr_i.spm_base[AddrW-1:SpmW],
      spm_way_i,
      spm_num_ways_i
  );
  assign send_ok = (state_q != LPF_ST_ERROR) && (state_q != LPF_ST_IDLE);
  assign wr_spm_err = send_ok && wr_valid && wr_dec.in_win && !wr_dec.slot_ok;
  assign rd_spm_err = send_ok && rd_valid && rd_dec.in_win && !rd_dec.slot_ok;
  assign wr_want = send_ok && wr_valid && !wr_spm_err;
  assign rd_want = send_ok && rd_valid && !rd_spm_err && !wr_valid;
  assign req_valid_o = wr_want || rd_want || (pf_want && !wr_valid && !rd_valid);

  always_comb begin : p_req
    req_o = '0;
    req_o.prot = cfg_i.prot;
    req_o.alloc = cfg_i.alloc;
    req_o.part = cfg_i.part_en ? cfg_i.part : '0;
    if (wr_valid) begin
      req_o.kind = LPF_REQ_WR;
      req_o.op = wr_dec.in_win ? AXL_OP_SPM_WRITE : AXL_OP_WRITE;
      req_o.line = wr_line;
      req_o.idx = TagIdxW'(wr_slot);
      req_o.bank_valid = wr_dec.in_win;
      req_o.bank = wr_dec.bank;
      req_o.way = wr_dec.in_win ? wr_dec.way : '0;
    end else if (rd_valid) begin
      req_o.kind = LPF_REQ_RD;
      req_o.op = rd_dec.in_win ? AXL_OP_SPM_READ : AXL_OP_READ;
      req_o.line = rd_line;
      req_o.idx = TagIdxW'(rd_slot);
      req_o.bank_valid = rd_dec.in_win;
      req_o.bank = rd_dec.bank;
      req_o.way = rd_dec.in_win ? rd_dec.way : '0;
    end else begin
      req_o.kind = LPF_REQ_PF;
      req_o.op = AXL_OP_PREFETCH;
      req_o.line = cand_line(cand_value_q, cfg_i.win_lo);
      req_o.idx = free_idx;
      req_o.part = cfg_i.part_en ? cfg_i.part : last_part_q;
      req_o.alloc = 1'b1;
      req_o.prot = '0;
      req_o.bank = cand_bank_q;
    end
  end

  // Line address of an entry value in the window starting at page win_lo.
  function automatic logic [LineAddrW-1:0] cand_line(logic [EntryW-1:0] value,
                                                     logic [PageW-1:0] win_lo);
    logic [LineAddrW-1:0] base;
    base = {win_lo, LinesPerPageW'(0)};
    return base + LineAddrW'(value);
  endfunction

  assign wr_gnt = gnt_i && (req_o.kind == LPF_REQ_WR);
  assign rd_gnt = gnt_i && (req_o.kind == LPF_REQ_RD);
  assign pf_gnt = gnt_i && (req_o.kind == LPF_REQ_PF);

  // ---------------------------------------------------------------------------------------------
  // Errors, busy, status
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_err
    err_valid = 1'b0;
    err_kind  = LPF_ERR_NONE;
    err_line  = '0;
    if (wr_err_valid) begin
      err_valid = 1'b1;
      err_kind  = LPF_ERR_WR_RESP;
      err_line  = wr_err_line;
    end else if (rd_err_valid) begin
      err_valid = 1'b1;
      err_kind  = rd_err;
      err_line  = rd_err_line;
    end else if (wr_spm_err) begin
      err_valid = 1'b1;
      err_kind  = LPF_ERR_SPM_SLOT;
      err_line  = wr_line;
    end else if (rd_spm_err) begin
      err_valid = 1'b1;
      err_kind  = LPF_ERR_SPM_SLOT;
      err_line  = rd_line;
    end
  end

  assign busy = rd_busy || wr_inflight || (slot_busy_q != '0);
  // Work the engine may still do in RUN without a new event: a prefetch within the depth (sent,
  // skipped, or waiting for a slot, a credit or the candidate register), a list read, entries
  // moving into the ring.
  logic work;
  assign work = running && ((play_mode && (dist_i < PtrW'(depth)) && (dist_i < count)) ||
                            rd_valid || (rd_unpack && push_ready));
  assign pending = close_pend_q || wr_busy;

  logic ready_d;
  logic play_end_d;
  logic [RecCountW-1:0] rec_count_q;
  axl_lpf_status_t status_d, status_q;

  assign ready_d = play_mode && ((count >= WindowCnt) || rd_done);
  assign play_end_d = play_mode && rd_done && (count == '0) && !push_valid;

  always_comb begin : p_status
    status_d = '0;
    status_d.state = state_q;
    status_d.mode = mode_q;
    status_d.sel = sel_q;
    status_d.busy = busy || ((state_q != LPF_ST_ERROR) && pending) || work;
    status_d.ready = status_q.ready || ready_d;
    status_d.play_end = status_q.play_end || play_end_d;
    status_d.rec_ovf = rec_ovf;
    if (vld_q[m_q[RingW-1:0]] && (count != '0)) begin
      status_d.play_line = ring_q[m_q[RingW-1:0]].line;
      status_d.play_slot = ring_q[m_q[RingW-1:0]].slot;
    end else begin
      status_d.play_line = rd_next_line;
      status_d.play_slot = rd_next_slot;
    end
    status_d.rec_line = rec_line;
    status_d.rec_count = rec_count_q;
    status_d.refused = refused_d;
    status_d.err = err_q;
    status_d.err_line = err_line_q;
    if (clear) begin
      status_d.ready = 1'b0;
      status_d.play_end = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      state_q <= LPF_ST_IDLE;
      mode_q <= LPF_MODE_RECORD;
      sel_q <= 1'b0;
      refused_q <= LPF_REF_NONE;
      err_q <= LPF_ERR_NONE;
      err_line_q <= '0;
      close_pend_q <= 1'b0;
      close_end_q <= 1'b0;
      vld_q <= '0;
      m_q <= '0;
      i_q <= '0;
      tail_q <= '0;
      cand_vld_q <= 1'b0;
      slot_busy_q <= '0;
      rec_count_q <= '0;
      last_part_q <= '0;
      status_q <= '0;
    end else begin
      state_q <= state_d;
      refused_q <= refused_d;
      vld_q <= vld_d;
      m_q <= m_d;
      i_q <= i_d;
      tail_q <= clear ? '0 : tail_q + PtrW'(push_valid && push_ready);
      cand_vld_q <= !clear && vld_q[i_q[RingW-1:0]] && (i_d == i_q) && (i_q != tail_q);
      status_q <= status_d;
      if (clear) begin
        mode_q <= cmd_q.mode;
        sel_q <= cmd_q.sel;
        err_q <= LPF_ERR_NONE;
        err_line_q <= '0;
        rec_count_q <= '0;
        last_part_q <= '0;
      end else begin
        if (e2_match) last_part_q <= e2_q.part;
        if (err_valid && (state_q != LPF_ST_IDLE) && (err_q == LPF_ERR_NONE)) begin
          err_q <= err_kind;
          err_line_q <= err_line;
        end
        if (rec_strobe && (rec_count_q != '1)) rec_count_q <= rec_count_q + RecOne;
        // The new list replaces the old one at the end of a re-recording pass without error.
        if ((state_q == LPF_ST_STOPPING) && (state_d == LPF_ST_IDLE) &&
            (mode_q == LPF_MODE_REPLAY_RECORD)) begin
          sel_q <= !sel_q;
        end
      end
      if ((stop_take || pause_take) && rec_mode) begin
        close_pend_q <= 1'b1;
        close_end_q  <= stop_take;
      end else if (close_pend_q && (close_ready || (state_q == LPF_ST_ERROR))) begin
        close_pend_q <= 1'b0;
      end
      if (pf_gnt) slot_busy_q[free_idx] <= 1'b1;
      if (rsp_pf) slot_busy_q[rsp_i.tag[SlotIdxW-1:0]] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : p_data
    if (push_valid && push_ready) ring_q[tail_q[RingW-1:0]] <= push;
    cand_value_q <= ring_q[i_q[RingW-1:0]].value;
    cand_bank_q  <= ring_q[i_q[RingW-1:0]].bank;
    cand_spm_q   <= ring_q[i_q[RingW-1:0]].spm;
    if (pf_gnt) slot_bank_q[free_idx] <= cand_bank_q;
  end

  assign status_o = status_q;
  assign slot_bank_o = slot_bank_q;

  // PMU strobes decided by the engine.
  always_comb begin : p_pmu
    pmu_o = '0;
    pmu_o.pf_useful = e2_match && (PtrW'(k) < dist_i) && (e2_q.kind == AXL_PFE_PF_HIT);
    pmu_o.pf_late = e2_match && (PtrW'(k) < dist_i) && (e2_q.kind == AXL_PFE_INFLIGHT_HIT);
    pmu_o.pf_dropped = rsp_pf && rsp_i.pf_drop;
    pmu_o.match = e2_match;
    pmu_o.match_miss = e2_act && play_mode && !hit && !e2_stall;
    pmu_o.rec = rec_strobe;
    pmu_o.evt_drop = evt_drop;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(
      gen_chk_ring,
      (RingEntries >= MatchWindow + MaxDepth) && ((RingEntries & (RingEntries - 1)) == 0),
      "the ring must be a power of two holding the window and the depth")
  `AXL_ELAB_CHECK(gen_chk_slots, PfSlots == (1 << TagIdxW), "prefetch slots fill the tag")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT(a_ring_count, count <= RingCnt)
  `AXL_ASSERT(a_occ_bound,
              (occ_q[0] <= OccW'(3 * NumBanks + 2)) && (occ_q[1] <= OccW'(3 * NumBanks + 2)))
  `AXL_ASSERT(a_e2_gen, e2_valid_q && cmd_q_valid |-> (e2_q.gen == cmd_gen_q))
  `AXL_ASSERT(a_issue_in_ring, dist_i <= count)
  `AXL_ASSERT(a_vld_count, $countones(vld_q) == int'(count))
  `AXL_ASSERT(a_gnt_offered, gnt_i |-> req_valid_o)
  `AXL_ASSERT(a_pf_slot_free, pf_gnt |-> free_valid && !slot_busy_q[free_idx])
  `AXL_ASSERT(a_pf_credit, pf_gnt |-> credit_ok_i[cand_bank_q[BankIdxW-1:0]])
  `AXL_ASSERT(a_pf_not_spm, pf_gnt |-> !cand_spm_q)
  `AXL_ASSERT(a_pf_depth, pf_gnt |-> (dist_i < PtrW'(MaxDepth)))
  `AXL_ASSERT(a_rsp_pf_busy, rsp_pf |-> slot_busy_q[rsp_i.tag[SlotIdxW-1:0]])
  `AXL_ASSERT(a_match_in_window, e2_match |-> (kp1 <= count))
  `AXL_ASSERT(a_state_legal, state_q <= LPF_ST_ERROR)
  `AXL_ASSERT(a_quiet_paused, (state_q == LPF_ST_PAUSED) |-> !(rd_valid && rd_gnt))
  `AXL_ASSERT_ONEHOT0(a_take_onehot, {start_take, restore_take, stop_take, pause_take})
  `AXL_ASSERT_KNOWN(a_known_req, req_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
