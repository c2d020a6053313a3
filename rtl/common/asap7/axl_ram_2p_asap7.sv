// ASAP7 implementation of axl_ram_2p: the array is tiled in width and depth onto one type of the
// platform's one-read-one-write fakeregfile macros, the type with the least total footprint for
// this shape (fakeregfile_32x46, fakeregfile_64x64 or fakeregfile_128x64).
//
// Latency: as axl_ram_2p, read data the cycle after re_i. A write enables only the macro row
// that holds waddr_i, a read only the row that holds raddr_i; the row of the last read is
// registered to select the output, so rdata_o holds until the next read provided the macro keeps
// rdata_out while it is not read. A read of the word written in the same cycle returns the old
// word if the macro does so (the platform's views do not say; the simulation model does). Write
// data and mask are zero-padded to whole macros (wmask_i goes to the macros' per-bit wmask_in;
// axl_ram_2p passes all ones) and the pad columns of rdata_out are dropped. Both macro clocks
// are clk_i.
// Handshake: none.
`include "axl_assert.svh"

module axl_ram_2p_asap7 #(
    parameter int unsigned Width = 256,  // word width in bits
    parameter int unsigned Depth = 32,  // words
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth)  // address width
) (
    input  logic             clk_i,        // clock
    input  logic             test_mode_i,  // scan test mode
    // Write port
    input  logic             we_i,         // write in this cycle
    input  logic [AddrW-1:0] waddr_i,      // write address
    input  logic [Width-1:0] wdata_i,      // write data
    input  logic [Width-1:0] wmask_i,      // 1: write this bit
    // Read port
    input  logic             re_i,         // read in this cycle
    input  logic [AddrW-1:0] raddr_i,      // read address
    output logic [Width-1:0] rdata_o       // read data, one cycle after re_i
);

  localparam int unsigned NumTypes = 3;
  localparam int unsigned TypeDepth[NumTypes] = '{32, 64, 128};
  localparam int unsigned TypeWidth[NumTypes] = '{46, 64, 64};
  // Footprint in square micrometres: LEF size plus a 2 um placement halo on every side, so that
  // many small macros do not win over a few large ones.
  localparam int unsigned TypeArea[NumTypes] = '{210, 396, 465};

  // Macro area spent on this array with macros of mac_d words of mac_w bits and area mac_a.
  function automatic int unsigned tiled_area(int unsigned mac_d, int unsigned mac_w,
                                             int unsigned mac_a);
    return ((Width + mac_w - 1) / mac_w) * ((Depth + mac_d - 1) / mac_d) * mac_a;
  endfunction

  function automatic int unsigned best_type();
    int unsigned best;
    int unsigned best_area;
    best = 0;
    best_area = tiled_area(TypeDepth[0], TypeWidth[0], TypeArea[0]);
    for (int unsigned t = 1; t < NumTypes; t++) begin
      if (tiled_area(TypeDepth[t], TypeWidth[t], TypeArea[t]) < best_area) begin
        best = t;
        best_area = tiled_area(TypeDepth[t], TypeWidth[t], TypeArea[t]);
      end
    end
    return best;
  endfunction

  localparam int unsigned Type = best_type();  // index into the shape tables
  localparam int unsigned MacroD = TypeDepth[Type];
  localparam int unsigned MacroW = TypeWidth[Type];
  localparam int unsigned MacroAW = $clog2(MacroD);
  localparam int unsigned TilesW = (Width + MacroW - 1) / MacroW;
  localparam int unsigned TilesD = (Depth + MacroD - 1) / MacroD;
  localparam int unsigned RowW = axl_pkg::idx_w(TilesD);
  localparam int unsigned PadW = TilesW * MacroW;

  logic [MacroAW-1:0] macro_waddr;  // write address within a macro
  logic [MacroAW-1:0] macro_raddr;  // read address within a macro
  logic [RowW-1:0] wrow;  // macro row addressed by waddr_i
  logic [RowW-1:0] rrow;  // macro row addressed by raddr_i
  logic [RowW-1:0] rd_row_q;  // macro row of the last read
  logic [PadW-1:0] wdata_pad;
  logic [PadW-1:0] wmask_pad;
  logic [TilesD-1:0][PadW-1:0] rdata_row;
  // The pad columns of the last macro column are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadW-1:0] rdata_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  if (AddrW > MacroAW) begin : gen_deep
    assign macro_waddr = waddr_i[MacroAW-1:0];
    assign macro_raddr = raddr_i[MacroAW-1:0];
    assign wrow = waddr_i[AddrW-1:MacroAW];
    assign rrow = raddr_i[AddrW-1:MacroAW];
  end else if (AddrW == MacroAW) begin : gen_exact
    assign macro_waddr = waddr_i;
    assign macro_raddr = raddr_i;
    assign wrow = '0;
    assign rrow = '0;
  end else begin : gen_shallow
    assign macro_waddr = {{(MacroAW - AddrW) {1'b0}}, waddr_i};
    assign macro_raddr = {{(MacroAW - AddrW) {1'b0}}, raddr_i};
    assign wrow = '0;
    assign rrow = '0;
  end

  if (PadW > Width) begin : gen_wpad
    assign wdata_pad = {{(PadW - Width) {1'b0}}, wdata_i};
    assign wmask_pad = {{(PadW - Width) {1'b0}}, wmask_i};
  end else begin : gen_wexact
    assign wdata_pad = wdata_i;
    assign wmask_pad = wmask_i;
  end

  // Output select register; datapath only, written on a read (a clock-gated group from
  // axl_cg_reg's minimum width up, enable flops below it).
  axl_cg_reg #(
      .Width(RowW)
  ) u_rd_row (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (re_i),
      .d_i        (rrow),
      .q_o        (rd_row_q)
  );

  for (genvar r = 0; r < TilesD; r++) begin : gen_row
    localparam logic [RowW-1:0] RowIdx = RowW'(unsigned'(r));
    logic wen;
    logic ren;
    assign wen = we_i && (wrow == RowIdx);
    assign ren = re_i && (rrow == RowIdx);
    for (genvar c = 0; c < TilesW; c++) begin : gen_col
      if (Type == 0) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_row[r][c*MacroW+:MacroW]),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroW+:MacroW]),
            .wmask_in (wmask_pad[c*MacroW+:MacroW])
        );
      end else if (Type == 1) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_row[r][c*MacroW+:MacroW]),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroW+:MacroW]),
            .wmask_in (wmask_pad[c*MacroW+:MacroW])
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_row[r][c*MacroW+:MacroW]),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroW+:MacroW]),
            .wmask_in (wmask_pad[c*MacroW+:MacroW])
        );
      end
    end
  end

  assign rdata_sel = rdata_row[rd_row_q];
  assign rdata_o   = rdata_sel[Width-1:0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 1, "Depth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")

  `AXL_ASSERT(a_known_wr, we_i |-> !$isunknown({waddr_i, wmask_i}), clk_i, 1'b1)
  `AXL_ASSERT(a_known_rd, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule
