// Event intake of one list engine: one event per cycle out of the events of every bank.
//
// Stage F: each bank's event is checked against the engine's binding (kind, list hint, source
// port, partition, page window) and, when it belongs to the engine, registered with its entry
// value (line address minus the window's first line, 24 bits). Stage A: the events of one cycle
// enter an ordered queue of QueueDepth entries in bank order (up to NumBanks per cycle), so
// that the engine takes every event in strobe order, banks in index order within a cycle; the
// events that find no space are dropped (drop_o). The head (or, with the queue empty, the
// first event of the cycle) loads the output register (stage E1 of the engine).
// Latency: an event is in out_o two cycles after its strobe when the queue is empty and the
// output register is free. Handshake: out_valid_o/out_ready_i, valid/ready, out_valid_o from a
// flop. The engine's state is not looked at here: the engine decides an event's fate at E2.
// Each event carries the engine's command generation of its strobe cycle; while a command
// waits for the events before it (hold_i), only an event of that older generation may load the
// output register. The unit counts the events it takes (in_n_o, all of generation gen_i) and
// those it drops, by generation (drop_n_o).
`include "axl_assert.svh"

module axl_lpf_evt #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumBanks = Cfg.NumBanks  // banks
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Binding of the engine
    // Only the port, the partition and the window of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_lpf_pkg::axl_lpf_cfg_t cfg_i,  // configuration of the engine
    /* verilator lint_on UNUSEDSIGNAL */
    // Events from the banks
    input logic [NumBanks-1:0] evt_valid_i,  // event strobe per bank
    input axl_lpf_pkg::axl_lpf_event_t [NumBanks-1:0] evt_i,  // event per bank
    input logic gen_i,  // command generation of this cycle's events
    input logic hold_i,  // a command waits for the events of generation hold_gen_i
    input logic hold_gen_i,  // that generation
    output logic drop_o,  // an event of the engine was dropped at a full FIFO
    output logic [axl_pkg::BankW:0] in_n_o,  // events of the engine strobed in this cycle
    output logic [1:0][axl_pkg::BankW:0] drop_n_o,  // events dropped, per generation
    // Event toward the match stages
    output logic out_valid_o,  // event valid (stage E1)
    input logic out_ready_i,  // the engine takes it
    output axl_lpf_pkg::axl_lpf_evt_t out_o  // event
);

  import axl_pkg::*;
  import axl_lpf_pkg::*;

  localparam int unsigned QueueDepth = (NumBanks > 2) ? 8 : 4;  // ordered queue entries
  localparam int unsigned QIdxW = $clog2(QueueDepth);
  localparam int unsigned QCntW = QIdxW + 1;

  // ---------------------------------------------------------------------------------------------
  // Stage F: binding filter and entry value, registered per bank
  // ---------------------------------------------------------------------------------------------
  logic         [NumBanks-1:0] mine;  // the event belongs to the engine
  logic         [NumBanks-1:0] f_valid_q;
  axl_lpf_evt_t [NumBanks-1:0] f_d;
  axl_lpf_evt_t [NumBanks-1:0] f_q;
  logic         [NumBanks-1:0] drop;

  for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
    logic [PageW-1:0] page;  // page of the event's line
    logic kind_ok;

    assign page = evt_i[k].pf.line[LineAddrW-1:LinesPerPageW];
    assign kind_ok = (evt_i[k].pf.kind == AXL_PFE_DEMAND_MISS) ||
        (evt_i[k].pf.kind == AXL_PFE_INFLIGHT_HIT) || (evt_i[k].pf.kind == AXL_PFE_PF_HIT);
    assign mine[k] = evt_valid_i[k] && kind_ok && (evt_i[k].pf.pf_hint == LpfHint) &&
        (32'(evt_i[k].src) < Cfg.NumPorts) && (evt_i[k].src[PortW-1:0] == cfg_i.port) &&
        (evt_i[k].src[2] == 1'b0) && (!cfg_i.part_en || (evt_i[k].pf.part == cfg_i.part)) &&
        (page >= cfg_i.win_lo) && (page <= cfg_i.win_hi);

    // Entry value: the line minus the window's first line, modulo 2^24. The window's first line
    // has six zero bits, so the low six bits pass and the upper 18 bits are subtracted.
    always_comb begin : p_f_d
      f_d[k].kind = evt_i[k].pf.kind;
      f_d[k].gen = gen_i;
      f_d[k].write = evt_i[k].write;
      f_d[k].part = evt_i[k].pf.part;
      f_d[k].value = {
        evt_i[k].pf.line[EntryW-1:LinesPerPageW] - cfg_i.win_lo[WinPagesW-1:0],
        evt_i[k].pf.line[LinesPerPageW-1:0]
      };
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_f_valid
      if (!rst_ni) begin
        f_valid_q[k] <= 1'b0;
      end else begin
        f_valid_q[k] <= mine[k];
      end
    end

    always_ff @(posedge clk_i) begin : p_f_data
      if (mine[k]) f_q[k] <= f_d[k];
    end

  end

  assign drop_o = |drop;

  always_comb begin : p_counts
    in_n_o   = '0;
    drop_n_o = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      in_n_o = in_n_o + (BankW + 1)'(mine[k]);
      if (drop[k]) drop_n_o[f_q[k].gen] = drop_n_o[f_q[k].gen] + (BankW + 1)'(1'b1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage A: ordered queue and output register
  // ---------------------------------------------------------------------------------------------
  axl_lpf_evt_t [QueueDepth-1:0] q_q;
  logic [QIdxW-1:0] rd_q;  // queue head
  logic [QIdxW-1:0] wr_q;  // next free position
  logic [QCntW-1:0] cnt_q;  // entries held
  logic [QCntW-1:0] space;  // free positions at the start of the cycle
  logic q_empty;
  logic [NumBanks-1:0] lane_first;  // the cycle's first event (bypass candidate)
  logic [NumBanks-1:0][QCntW-1:0] rank;  // events of the cycle in lower banks
  logic out_free;  // the output register may load
  logic may_load;  // the candidate passes the command hold
  logic bypass;  // the cycle's first event goes straight to the output register
  logic pop;  // the head goes to the output register
  logic [NumBanks-1:0] push;  // event k enters the queue
  logic [NumBanks-1:0][QIdxW-1:0] push_pos;  // its position
  logic [QCntW-1:0] n_push;
  axl_lpf_evt_t cand;  // what the output register may load
  logic out_valid_d;
  logic out_valid_q;
  axl_lpf_evt_t out_q;

  assign q_empty = (cnt_q == '0);
  assign space = QCntW'(QueueDepth) - cnt_q;
  assign out_free = !out_valid_q || out_ready_i;

  always_comb begin : p_rank
    logic [QCntW-1:0] c;
    c = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      rank[k] = c;
      lane_first[k] = f_valid_q[k] && (c == '0);
      c = c + QCntW'(f_valid_q[k]);
    end
  end

  always_comb begin : p_cand
    cand = q_q[rd_q];
    if (q_empty) begin
      for (int unsigned k = 0; k < NumBanks; k++) begin
        if (lane_first[k]) cand = f_q[k];
      end
    end
  end

  assign may_load = !hold_i || (cand.gen == hold_gen_i);
  assign pop = !q_empty && out_free && may_load;
  assign bypass = q_empty && (f_valid_q != '0) && out_free && may_load;

  // Events of the cycle take the free positions in bank order; with the bypass the first one
  // skips the queue and the others move down by one.
  always_comb begin : p_push
    push = '0;
    push_pos = '0;
    n_push = '0;
    drop = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      logic [QCntW-1:0] r;
      r = rank[k] - QCntW'(bypass);
      if (f_valid_q[k] && !(bypass && lane_first[k])) begin
        if (r < space) begin
          push[k] = 1'b1;
          push_pos[k] = wr_q + r[QIdxW-1:0];
          n_push = n_push + QCntW'(1'b1);
        end else begin
          drop[k] = 1'b1;
        end
      end
    end
  end

  always_comb begin : p_out_valid
    out_valid_d = out_valid_q;
    if (pop || bypass) begin
      out_valid_d = 1'b1;
    end else if (out_ready_i) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      rd_q <= '0;
      wr_q <= '0;
      cnt_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      rd_q <= rd_q + QIdxW'(pop);
      wr_q <= wr_q + n_push[QIdxW-1:0];
      cnt_q <= cnt_q + n_push - QCntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin : p_data
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (push[k]) q_q[push_pos[k]] <= f_q[k];
    end
    if (pop || bypass) out_q <= cand;
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_queue, QueueDepth >= NumBanks, "the queue must take one cycle's events")
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= MaxBanks),
                  "NumBanks must be 1 to 4")
  `AXL_ELAB_CHECK(gen_chk_entry, EntryW == WinPagesW + LinesPerPageW,
                  "an entry must name every line of the largest window")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT(a_cnt_bound, cnt_q <= QCntW'(QueueDepth))
  `AXL_ASSERT_ONEHOT0(a_first_onehot, lane_first)
  `AXL_ASSERT_NEVER(a_pop_and_bypass, pop && bypass)
  `AXL_ASSERT(a_drop_full, (drop != '0) |-> (n_push == space))
  `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o, out_ready_i, out_o)
  `AXL_ASSERT_KNOWN(a_known_valid, out_valid_o)
  `AXL_ASSERT_KNOWN(a_known_drop, drop_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
