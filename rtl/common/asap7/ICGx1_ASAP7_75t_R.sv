// Black-box module of the ASAP7 integrated clock gate ICGx1_ASAP7_75t_R (standard-cell library,
// SEQ group): GCLK = CLK while (ENA or SE) was high at the last low phase of CLK.
//
// Instantiated only by axl_clk_gate under SYNTHESIS with AXL_ASAP7, so that the scan test
// enable reaches the cell's SE pin. Synthesis sees a black box (the layout flow also black-boxes
// every cell of its Liberty views); timing and function come from the platform's Liberty view.
// Pin names are the cell's. Latency: one low phase of CLK from ENA or SE to GCLK. No handshake.
`include "axl_assert.svh"

(* blackbox *)
module ICGx1_ASAP7_75t_R (
    input  logic CLK,  // clock in
    input  logic ENA,  // functional enable
    input  logic SE,   // test enable, forces the clock on
    output logic GCLK  // gated clock
);

  // ---------------------------------------------------------------------------------------------
  // Assertions: none (a library cell; the wrapper axl_clk_gate carries the checks).
  // ---------------------------------------------------------------------------------------------

endmodule
