// ASAP7 implementation of axl_ram_1p: the array is tiled in width and depth onto one type of the
// platform's single-port fakeram macros, the type with the least total footprint for this shape
// (fakeram7_256x256, fakeram7_64x256, fakeram7_2048x39, fakeram7_256x32 or fakeram7_256x34).
//
// Latency: as axl_ram_1p, read data the cycle after a read access. Only the macro row that holds
// the address is enabled; the row of the last read is registered to select the output, so
// rdata_o holds until the next read provided the macro keeps rd_out while it is not read. Write
// data is zero-padded to whole macros and the pad columns of rd_out are dropped.
// RegCtl = 1: req_i, we_i and addr_i are presented a cycle before the access and registered
// here, one copy per macro column (address, write enable, and the chip enable of each macro of
// the column), so that no register drives the pins of more than one column. The copies are
// marked keep: synthesis would otherwise merge the identical registers into one. A further copy
// of the request, write enable and row drives the output row select. No reset (axl_ram_1p).
// Handshake: none.
`include "axl_assert.svh"

module axl_ram_1p_asap7 #(
    parameter int unsigned Width = 576,  // word width in bits
    parameter int unsigned Depth = 256,  // words
    parameter bit RegCtl = 1'b0,  // 1: req_i, we_i, addr_i registered here, per macro column
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth)  // address width
) (
    input  logic             clk_i,    // clock
    input  logic             req_i,    // read or write (in the next cycle with RegCtl)
    input  logic             we_i,     // 1: write, 0: read
    input  logic [AddrW-1:0] addr_i,   // word address
    input  logic [Width-1:0] wdata_i,  // write data
    output logic [Width-1:0] rdata_o   // read data, one cycle after a read access
);

  localparam int unsigned NumTypes = 5;
  localparam int unsigned TypeDepth[NumTypes] = '{256, 64, 2048, 256, 256};
  localparam int unsigned TypeWidth[NumTypes] = '{256, 256, 39, 32, 34};
  // Footprint in square micrometres: LEF size plus a 2 um placement halo on every side, so that
  // many small macros do not win over a few large ones.
  localparam int unsigned TypeArea[NumTypes] = '{3278, 1892, 4151, 569, 595};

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

  logic [MacroAW-1:0] macro_addr;  // word address within a macro
  logic [RowW-1:0] row;  // macro row addressed by addr_i
  logic [RowW-1:0] rd_row_q;  // macro row of the last read
  logic [PadW-1:0] wdata_pad;
  logic [TilesD-1:0][PadW-1:0] rdata_row;
  // The pad columns of the last macro column are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadW-1:0] rdata_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  if (AddrW > MacroAW) begin : gen_deep
    assign macro_addr = addr_i[MacroAW-1:0];
    assign row = addr_i[AddrW-1:MacroAW];
  end else if (AddrW == MacroAW) begin : gen_exact
    assign macro_addr = addr_i;
    assign row = '0;
  end else begin : gen_shallow
    assign macro_addr = {{(MacroAW - AddrW) {1'b0}}, addr_i};
    assign row = '0;
  end

  if (PadW > Width) begin : gen_wpad
    assign wdata_pad = {{(PadW - Width) {1'b0}}, wdata_i};
  end else begin : gen_wexact
    assign wdata_pad = wdata_i;
  end

  // Access of this cycle for the output row select: the inputs, or a registered copy of them.
  logic            acc_rd;  // a read access in this cycle
  logic [RowW-1:0] acc_row;  // its macro row

  if (RegCtl) begin : gen_sel_reg
    logic            req_q;
    logic            we_q;
    logic [RowW-1:0] row_q;

    (* keep *)
    always_ff @(posedge clk_i) begin : p_sel
      req_q <= req_i;
      we_q  <= we_i;
      row_q <= row;
    end

    assign acc_rd  = req_q && !we_q;
    assign acc_row = row_q;
  end else begin : gen_sel_direct
    assign acc_rd  = req_i && !we_i;
    assign acc_row = row;
  end

  // Output select register; datapath only, written on a read.
  always_ff @(posedge clk_i) begin : p_rd_row
    if (acc_rd) begin
      rd_row_q <= acc_row;
    end
  end

  for (genvar c = 0; c < TilesW; c++) begin : gen_col
    // Pins of this column's macros: chip enable per row, write enable, address.
    logic [ TilesD-1:0] col_ce;
    logic               col_we;
    logic [MacroAW-1:0] col_addr;

    if (RegCtl) begin : gen_pin_reg
      logic [ TilesD-1:0] ce_q;
      logic               we_q;
      logic [MacroAW-1:0] addr_q;

      // The column's own copy; keep stops the merge of the copies of different columns.
      (* keep *)
      always_ff @(posedge clk_i) begin : p_pin
        for (int unsigned r = 0; r < TilesD; r++) begin
          ce_q[r] <= req_i && (32'(row) == r);
        end
        we_q   <= we_i;
        addr_q <= macro_addr;
      end

      assign col_ce   = ce_q;
      assign col_we   = we_q;
      assign col_addr = addr_q;
    end else begin : gen_pin_direct
      for (genvar r = 0; r < TilesD; r++) begin : gen_ce
        assign col_ce[r] = req_i && (32'(row) == r);
      end
      assign col_we   = we_i;
      assign col_addr = macro_addr;
    end

    for (genvar r = 0; r < TilesD; r++) begin : gen_row
      if (Type == 0) begin : gen_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[r]),
            .we_in  (col_we),
            .addr_in(col_addr),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_row[r][c*MacroW+:MacroW])
        );
      end else if (Type == 1) begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[r]),
            .we_in  (col_we),
            .addr_in(col_addr),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_row[r][c*MacroW+:MacroW])
        );
      end else if (Type == 2) begin : gen_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[r]),
            .we_in  (col_we),
            .addr_in(col_addr),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_row[r][c*MacroW+:MacroW])
        );
      end else if (Type == 3) begin : gen_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[r]),
            .we_in  (col_we),
            .addr_in(col_addr),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_row[r][c*MacroW+:MacroW])
        );
      end else begin : gen_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[r]),
            .we_in  (col_we),
            .addr_in(col_addr),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_row[r][c*MacroW+:MacroW])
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

  `AXL_ASSERT(a_known_req, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
