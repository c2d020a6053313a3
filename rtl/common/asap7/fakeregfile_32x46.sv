// Black-box module of the ASAP7 fakeregfile_32x46 macro:
// one read port and one write port, 32 words of 46 bits, per-bit write mask.
//
// Synthesis sees a black box; the layout flow takes the macro from its LEF and Liberty views.
// In simulation the module holds the behavioural model axl_fakeregfile_model (read data the
// cycle after a read, held otherwise; masked write). Pin names are the macro's.
`include "axl_assert.svh"

(* blackbox *)
module fakeregfile_32x46 (
    // Read port
    input logic rclk,  // read clock
    input logic ren_in,  // read enable
    input logic [4:0] raddr_in,  // read address
    output logic [45:0] rdata_out,  // read data
    // Write port
    input logic wclk,  // write clock
    input logic wen_in,  // write enable
    input logic [4:0] waddr_in,  // write address
    input logic [45:0] wdata_in,  // write data
    input logic [45:0] wmask_in  // write mask, 1: write the bit
);

`ifndef SYNTHESIS
  axl_fakeregfile_model #(
      .Width(46),
      .Depth(32)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
`endif

  // ---------------------------------------------------------------------------------------------
  // Assertions: the macro's pins are checked in the model.
  // ---------------------------------------------------------------------------------------------

endmodule
