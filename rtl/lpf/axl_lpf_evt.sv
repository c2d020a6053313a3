// Event intake of one list engine: one event per cycle out of the events of every bank.
//
// Stage F: each bank's event is checked against the engine's binding (kind, list hint, source
// port, partition, page window) and, when it belongs to the engine, registered with its entry
// value (line address minus the window's first line, 24 bits). The register feeds a two-entry
// fall-through FIFO per bank; an event that finds its FIFO full is dropped (drop_o). Stage A: a
// round-robin arbiter over the FIFO heads loads the output register (stage E1 of the engine).
// Latency: an event is in out_o two cycles after its strobe when its FIFO is empty and the
// output register is free. Handshake: out_valid_o/out_ready_i, valid/ready, out_valid_o from a
// flop. The engine's state is not looked at here: the engine decides an event's fate at E2.
// Each event carries the engine's command generation of its strobe cycle; while a command
// waits for the events before it (hold_i), only FIFO heads of that older generation compete,
// so that no later event passes an earlier one of another bank. The unit counts the events it
// takes (in_n_o, all of generation gen_i) and those it drops, by generation (drop_n_o).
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

  localparam int unsigned EvtW = $bits(axl_lpf_evt_t);
  localparam int unsigned BankIdxW = idx_w(NumBanks);
  localparam int unsigned CntW = $clog2(EvtFifoDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Stage F: binding filter and entry value, registered per bank
  // ---------------------------------------------------------------------------------------------
  logic         [NumBanks-1:0] mine;  // the event belongs to the engine
  logic         [NumBanks-1:0] f_valid_q;
  axl_lpf_evt_t [NumBanks-1:0] f_d;
  axl_lpf_evt_t [NumBanks-1:0] f_q;
  logic         [NumBanks-1:0] fifo_in_ready;
  logic         [NumBanks-1:0] fifo_out_valid;
  logic         [NumBanks-1:0] fifo_pop;
  axl_lpf_evt_t [NumBanks-1:0] fifo_out;
  logic         [NumBanks-1:0] drop;

  for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
    logic [PageW-1:0] page;  // page of the event's line
    logic kind_ok;
    logic [CntW-1:0] count;  // occupancy, read by an assertion only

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

    assign drop[k] = f_valid_q[k] && !fifo_in_ready[k];

    axl_fifo #(
        .Width      (EvtW),
        .Depth      (EvtFifoDepth),
        .FallThrough(1'b1)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (f_valid_q[k]),
        .in_ready_o (fifo_in_ready[k]),
        .in_data_i  (f_q[k]),
        .out_valid_o(fifo_out_valid[k]),
        .out_ready_i(fifo_pop[k]),
        .out_data_o (fifo_out[k]),
        .count_o    (count)
    );

    // The assertion macros sample the asynchronous reset synchronously in "disable iff".
    /* verilator lint_off SYNCASYNCNET */
    `AXL_ASSERT(a_drop_full, drop[k] |-> (32'(count) == EvtFifoDepth))
    /* verilator lint_on SYNCASYNCNET */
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
  // Stage A: arbitration into the output register
  // ---------------------------------------------------------------------------------------------
  logic         [NumBanks-1:0] heads;  // FIFO heads that may compete
  logic         [NumBanks-1:0] gnt;
  logic         [BankIdxW-1:0] gnt_idx;
  logic                        gnt_valid;
  logic                        load;  // the output register takes the granted head
  logic                        out_valid_d;
  logic                        out_valid_q;
  axl_lpf_evt_t                out_q;

  axl_rr_arb #(
      .N(NumBanks)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (heads),
      .advance_i  (load),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  for (genvar k = 0; k < NumBanks; k++) begin : gen_heads
    assign heads[k] = fifo_out_valid[k] && (!hold_i || (fifo_out[k].gen == hold_gen_i));
  end

  assign load     = gnt_valid && (!out_valid_q || out_ready_i);
  assign fifo_pop = load ? gnt : '0;

  always_comb begin : p_out_valid
    out_valid_d = out_valid_q;
    if (load) begin
      out_valid_d = 1'b1;
    end else if (out_ready_i) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_data
    if (load) out_q <= fifo_out[gnt_idx];
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_banks, (NumBanks >= 1) && (NumBanks <= MaxBanks),
                  "NumBanks must be 1 to 4")
  `AXL_ELAB_CHECK(gen_chk_entry, EntryW == WinPagesW + LinesPerPageW,
                  "an entry must name every line of the largest window")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt)
  `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o, out_ready_i, out_o)
  `AXL_ASSERT_KNOWN(a_known_valid, out_valid_o)
  `AXL_ASSERT_KNOWN(a_known_drop, drop_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
