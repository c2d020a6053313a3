// Four-state model of an ASAP7 fakeregfile macro (one read, one write port, per-bit write
// mask) for the Icarus reset check (make gatesim): the module axl_fakeregfile_model that the
// macro black boxes of rtl/common/asap7 instantiate, in place of the two-state model there.
// Its words start unknown (X), as a register file's content is at power-up.
// Latency: rdata_out the cycle after a read (ren_in high), held otherwise; a read and a write
// of one word at one edge read the old word.
module axl_fakeregfile_model #(
    parameter integer Width = 64,  // word width of the macro
    parameter integer Depth = 64,  // words of the macro, a power of two
    parameter integer AddrW = $clog2(Depth)  // address width
) (
    input wire rclk,  // read clock
    input wire ren_in,  // read in this cycle
    input wire [AddrW-1:0] raddr_in,  // read address
    output reg [Width-1:0] rdata_out,  // read data
    input wire wclk,  // write clock
    input wire wen_in,  // write in this cycle
    input wire [AddrW-1:0] waddr_in,  // write address
    input wire [Width-1:0] wdata_in,  // write data
    input wire [Width-1:0] wmask_in  // 1: write this bit
);

  reg [Width-1:0] mem[0:Depth-1];

  always @(posedge wclk) begin
    if (wen_in === 1'bx) begin
      mem[waddr_in] <= {Width{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'bx) begin
      rdata_out <= {Width{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
