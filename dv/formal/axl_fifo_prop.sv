// Property wrapper of axl_fifo: the cell's contract in doc/common_cells.rst as properties that
// SymbiYosys proves (FORMAL defined) and Verilator checks as concurrent assertions.
//
// The wrapper passes every port of the cell through and keeps a reference model written from
// the contract: an occupancy count (push, pop, flush_i) and one tracked word. The tracked word
// is the payload of a push in which track_i is high while no word is tracked; the model counts
// the entries ahead of it and, when it reaches the head, the popped data must equal it. Since
// the proof may choose any push, this covers no loss, no duplication and order for every word.
// A flush_i drops the tracked word, as it drops every entry. With FallThrough the output
// stability of a bypassed word needs the input handshake rule, which is then assumed.
// Latency and handshakes are those of axl_fifo; the wrapper adds no logic on the cell's paths.
`include "axl_fv.svh"

module axl_fifo_prop #(
    parameter int unsigned Width = 4,  // payload width in bits
    parameter int unsigned Depth = 3,  // entries, 1 or more
    parameter bit FallThrough = 0,  // 1: empty FIFO passes input through combinationally
    localparam int unsigned CountW = unsigned'($clog2(Depth + 1))  // width of count_o
) (
    input  logic              clk_i,        // clock
    input  logic              rst_ni,       // asynchronous reset, active low
    input  logic              flush_i,      // synchronous clear of all entries
    // Push side
    input  logic              in_valid_i,   // push request
    output logic              in_ready_o,   // space available
    input  logic [ Width-1:0] in_data_i,    // push payload
    // Pop side
    output logic              out_valid_o,  // head entry available
    input  logic              out_ready_i,  // consumer takes the head entry
    output logic [ Width-1:0] out_data_o,   // head payload
    // Status
    output logic [CountW-1:0] count_o,      // entries held
    // Reference model
    input  logic              track_i       // track the word pushed in this cycle
);

  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [CountW-1:0] CountOne = 1;

  axl_fifo #(
      .Width      (Width),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

  `AXL_FV_SETUP

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------
  logic push;  // input transfer
  logic pop;  // output transfer
  logic [CountW-1:0] count_m_d, count_m_q;  // entries held
  logic trk_valid_d, trk_valid_q;  // a word is tracked
  logic [CountW-1:0] trk_ahead_d, trk_ahead_q;  // entries ahead of the tracked word
  logic [Width-1:0] trk_data_q;  // payload of the tracked word
  logic trk_head;  // the tracked word is at the head
  logic trk_start;  // the word pushed in this cycle becomes the tracked word
  logic bypass_pop;  // a word pushed into an empty FIFO is popped in the same cycle

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign bypass_pop = push && pop && (count_m_q == '0);
  assign trk_head = trk_valid_q && (trk_ahead_q == '0);
  // A word that passes straight through is checked in its own cycle and not tracked.
  assign trk_start = push && track_i && !trk_valid_q && !flush_i && !bypass_pop;

  always_comb begin
    count_m_d = count_m_q;
    if (flush_i) begin
      count_m_d = '0;
    end else if (push && !pop) begin
      count_m_d = count_m_q + CountOne;
    end else if (pop && !push) begin
      count_m_d = count_m_q - CountOne;
    end
  end

  always_comb begin
    trk_valid_d = trk_valid_q;
    trk_ahead_d = trk_ahead_q;
    if (flush_i) begin
      trk_valid_d = 1'b0;
    end else if (trk_valid_q) begin
      if (pop && trk_head) begin
        trk_valid_d = 1'b0;
      end else if (pop) begin
        trk_ahead_d = trk_ahead_q - CountOne;
      end
    end else if (trk_start) begin
      trk_valid_d = 1'b1;
      trk_ahead_d = pop ? count_m_q - CountOne : count_m_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_model
    if (!rst_ni) begin
      count_m_q   <= '0;
      trk_valid_q <= 1'b0;
      trk_ahead_q <= '0;
    end else begin
      count_m_q   <= count_m_d;
      trk_valid_q <= trk_valid_d;
      trk_ahead_q <= trk_ahead_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_trk_data
    if (trk_start) begin
      trk_data_q <= in_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  // count_o is the number of entries held, never above Depth.
  `AXL_FV_ASSERT(p_count, count_o == count_m_q)
  // The bound is a property only where count_o can encode values above Depth.
  if ((2 ** CountW) - 1 > Depth) begin : gen_count_bound
    `AXL_FV_ASSERT(p_count_bound, count_o <= FullCount)
  end
  // No push into a full FIFO (with FallThrough: unless it is popped in the same cycle).
  `AXL_FV_ASSERT(p_no_overflow, !(push && (count_m_q == FullCount) && !(FallThrough && pop)))
  // No pop from an empty FIFO (with FallThrough: unless the word passes through).
  `AXL_FV_ASSERT(p_no_underflow, !(pop && (count_m_q == '0) && !(FallThrough && push)))
  // in_ready_o is low only when full.
  `AXL_FV_ASSERT(p_in_ready, in_ready_o || (count_m_q == FullCount))
  // out_valid_o exactly when an entry is held, or an input passes through an empty FIFO.
  `AXL_FV_ASSERT(p_out_valid, out_valid_o == ((count_m_q != '0) || (FallThrough && in_valid_i)))
  // The tracked word leaves when it reaches the head, with its payload.
  `AXL_FV_ASSERT(p_order, !(pop && trk_head && !flush_i && (out_data_o != trk_data_q)))
  // A word passed through an empty FIFO carries its payload.
  `AXL_FV_ASSERT(p_order_bypass, !(bypass_pop && !flush_i && (out_data_o != in_data_i)))

  // Output handshake: a word not taken stays with its payload, except across a flush.
`ifdef FORMAL
  logic out_hold_q;
  logic [Width-1:0] out_data_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hold
    if (!rst_ni) begin
      out_hold_q <= 1'b0;
    end else begin
      out_hold_q <= out_valid_o && !out_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_prev_data
    out_data_prev_q <= out_data_o;
  end

  `AXL_FV_ASSERT(p_out_stable, !out_hold_q || (out_valid_o && (out_data_o == out_data_prev_q)))

  // The source keeps an offer until it is taken; needed only where the input reaches the output.
  if (FallThrough) begin : gen_in_rule
    logic in_hold_q;
    logic [Width-1:0] in_data_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_in_hold
      if (!rst_ni) begin
        in_hold_q <= 1'b0;
      end else begin
        in_hold_q <= in_valid_i && !in_ready_o;
      end
    end

    always_ff @(posedge clk_i) begin : p_in_prev_data
      in_data_prev_q <= in_data_i;
    end

    `AXL_FV_ASSUME(m_in_stable, !in_hold_q || (in_valid_i && (in_data_i == in_data_prev_q)))
  end
`else
  logic out_hold;  // output offered and not taken, no flush
  logic in_hold;  // input offered and not taken

  assign out_hold = out_valid_o && !out_ready_i && !flush_i;
  assign in_hold  = in_valid_i && !in_ready_o;

  `AXL_ASSERT(p_out_stable, out_hold |=> out_valid_o && $stable(out_data_o))
  `AXL_ASSUME(m_in_stable, in_hold |=> in_valid_i && $stable(in_data_i))
`endif

  // Reachability of the properties' conditions.
  `AXL_FV_COVER(c_order_full, pop && trk_head && (count_m_q == FullCount))
  `AXL_FV_COVER(c_flush_full, flush_i && (count_m_q == FullCount))
  `AXL_FV_COVER(c_stall_full, out_valid_o && !out_ready_i && (count_m_q == FullCount))
  if (FallThrough) begin : gen_cover_ft
    `AXL_FV_COVER(c_bypass, bypass_pop && !flush_i)
    `AXL_FV_COVER(c_push_pop_full, push && pop && (count_m_q == FullCount))
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
