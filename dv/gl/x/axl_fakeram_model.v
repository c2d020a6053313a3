// Four-state model of an ASAP7 fakeram macro for the Icarus reset check (make gatesim): the
// module axl_fakeram_model that the macro black boxes of rtl/common/asap7 instantiate, in
// place of the two-state model there. Its words start unknown (X), as a RAM's content is at
// power-up, so a control output that depends on a word not yet written shows X.
// Latency: rd_out the cycle after a read (ce_in high, we_in low), held otherwise.
module axl_fakeram_model #(
    parameter integer Width = 64,  // word width of the macro
    parameter integer Depth = 256,  // words of the macro, a power of two
    parameter integer AddrW = $clog2(Depth)  // address width
) (
    input wire clk,  // clock
    input wire ce_in,  // chip enable: read or write in this cycle
    input wire we_in,  // 1: write, 0: read
    input wire [AddrW-1:0] addr_in,  // word address
    input wire [Width-1:0] wd_in,  // write data
    output reg [Width-1:0] rd_out  // read data
);

  reg [Width-1:0] mem[0:Depth-1];

  // A write or read with an unknown enable or address leaves the word or read data unknown.
  always @(posedge clk) begin
    if (ce_in === 1'bx || we_in === 1'bx) begin
      rd_out <= {Width{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
