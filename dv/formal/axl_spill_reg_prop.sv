// Property wrapper of axl_spill_reg: the cell's contract in doc/common_cells.rst as properties
// that SymbiYosys proves (FORMAL defined) and Verilator checks as concurrent assertions.
//
// The wrapper passes every port of the cell through and keeps a reference model written from
// the contract: the occupancy of the two entries and one tracked word (the payload of a push in
// which track_i is high while no word is tracked). The model counts the entries ahead of the
// tracked word; when it reaches the head, the popped data must equal it. Since the proof may
// choose any push, this covers no loss, no duplication and order for every word. Occupancy
// gives the rest of the contract: out_valid_o exactly when an entry is held (one cycle from
// input to output) and in_ready_o low only when both entries are held (full throughput).
// No assumption on either side: the properties hold for any input sequence.
`include "axl_fv.svh"

module axl_spill_reg_prop #(
    parameter int unsigned Width = 4  // payload width in bits
) (
    input  logic             clk_i,        // clock
    input  logic             rst_ni,       // asynchronous reset, active low
    // Input side
    input  logic             in_valid_i,   // input payload valid
    output logic             in_ready_o,   // skid entry free
    input  logic [Width-1:0] in_data_i,    // input payload
    // Output side
    output logic             out_valid_o,  // output entry holds a payload
    input  logic             out_ready_i,  // consumer takes the output entry
    output logic [Width-1:0] out_data_o,   // output payload
    // Reference model
    input  logic             track_i       // track the word pushed in this cycle
);

  localparam int unsigned Entries = 2;
  localparam int unsigned CountW = 2;
  localparam logic [CountW-1:0] FullCount = CountW'(Entries);
  localparam logic [CountW-1:0] CountOne = 1;

  axl_spill_reg #(
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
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

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign trk_head = trk_valid_q && (trk_ahead_q == '0);
  assign trk_start = push && track_i && !trk_valid_q;

  always_comb begin
    count_m_d = count_m_q;
    if (push && !pop) begin
      count_m_d = count_m_q + CountOne;
    end else if (pop && !push) begin
      count_m_d = count_m_q - CountOne;
    end
  end

  always_comb begin
    trk_valid_d = trk_valid_q;
    trk_ahead_d = trk_ahead_q;
    if (trk_valid_q) begin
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
  // No push while both entries are held, no pop while none is.
  `AXL_FV_ASSERT(p_no_overflow, !(push && (count_m_q == FullCount)))
  `AXL_FV_ASSERT(p_no_underflow, !(pop && (count_m_q == '0)))
  // in_ready_o is low exactly when both entries are held: full throughput.
  `AXL_FV_ASSERT(p_in_ready, in_ready_o == (count_m_q != FullCount))
  // out_valid_o exactly when an entry is held: one cycle from input to output.
  `AXL_FV_ASSERT(p_out_valid, out_valid_o == (count_m_q != '0))
  // The tracked word leaves when it reaches the head, with its payload.
  `AXL_FV_ASSERT(p_order, !(pop && trk_head && (out_data_o != trk_data_q)))

  // Output handshake: a word not taken stays with its payload.
`ifdef FORMAL
  logic out_hold_q;
  logic [Width-1:0] out_data_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hold
    if (!rst_ni) begin
      out_hold_q <= 1'b0;
    end else begin
      out_hold_q <= out_valid_o && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_prev_data
    out_data_prev_q <= out_data_o;
  end

  `AXL_FV_ASSERT(p_out_stable, !out_hold_q || (out_valid_o && (out_data_o == out_data_prev_q)))
`else
  `AXL_ASSERT(p_out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
`endif

  // Reachability of the properties' conditions.
  `AXL_FV_COVER(c_order_full, pop && trk_head && (count_m_q == FullCount))
  `AXL_FV_COVER(c_tracked_behind, pop && trk_valid_q && !trk_head)
  `AXL_FV_COVER(c_stall_full, out_valid_o && !out_ready_i && (count_m_q == FullCount))
  /* verilator lint_on SYNCASYNCNET */

endmodule
