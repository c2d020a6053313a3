// Clock-gated register group: Width datapath flops that load d_i at a rising edge of clk_i in a
// cycle with en_i high and hold otherwise, clocked through one axl_clk_gate.
//
// The flops have no reset and no enable multiplexer: the gate passes the clock edge only in an
// enabled cycle, so the group costs one clock gate instead of Width two-input multiplexers.
// Control state (anything that must reset) does not belong in this cell. The gate's enable is
// timed like a flop's data input (the gate's setup check to the rising edge of clk_i).
// MinGateW: a group narrower than this is built as plain flops with an enable. On ASAP7 the
// gate (ICGx1, 0.26 um2) costs about two enable multiplexers (AO22x1, 0.13 um2 each); the
// default of 4 bits keeps a saving of about one gate's area for the clock buffer that the gated
// net gets in clock-tree synthesis, and keeps single-bit and two-bit fields off the clock tree.
// Formal builds (FORMAL defined) use the enable form for every width: the proof tools time one
// clock only, and both forms load and hold in the same cycles. Scan test mode (test_mode_i high)
// drives the gate's test enable: the gated form then loads d_i at every edge; the enable form
// has no gate and ignores it.
// Latency: q_o shows d_i from the edge that loaded it. No handshake.
`include "axl_assert.svh"

module axl_cg_reg #(
    parameter int unsigned Width = 64,  // flops in the group
    parameter int unsigned MinGateW = 4  // narrowest group built with a clock gate (0: any)
) (
    input  logic             clk_i,        // clock
    // Unused where the enable form (narrow groups, FORMAL) has no clock gate.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             test_mode_i,  // scan test mode
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             en_i,         // load d_i at this cycle's rising edge
    input  logic [Width-1:0] d_i,          // next value
    output logic [Width-1:0] q_o           // register value
);

`ifdef FORMAL
  localparam bit Gate = 1'b0;
`else
  localparam bit Gate = Width >= MinGateW;
`endif

  logic [Width-1:0] q_q;

  if (Gate) begin : gen_gated
    logic clk_gated;  // clk_i in enabled cycles only

    axl_clk_gate u_cg (
        .clk_i    (clk_i),
        .en_i     (en_i),
        .test_en_i(test_mode_i),
        .clk_o    (clk_gated)
    );

    always_ff @(posedge clk_gated) begin : p_q
      q_q <= d_i;
    end
  end else begin : gen_enable
    always_ff @(posedge clk_i) begin : p_q
      if (en_i) begin
        q_q <= d_i;
      end
    end
  end

  assign q_o = q_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions (no reset port)
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")
  `AXL_ASSERT(a_known_en, !$isunknown(en_i), clk_i, 1'b1)

endmodule
