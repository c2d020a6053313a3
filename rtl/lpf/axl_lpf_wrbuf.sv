// Record buffer of one list engine: two list lines filled in turn and written as full lines.
//
// An entry is written at its three bytes of the open line in the buffer RAM (axl_ram_2p_be);
// the first entry of a line writes the whole line, so that the bytes of missing entries and the
// header are zero. The 21st entry also writes the header (count 21, end mark on line len - 1)
// and closes the line; a close command (pause or stop) writes the header of a partly filled
// line, or at a stop with an empty open line an empty end line. A closed line waits to be
// offered (wr_valid_o) while one of the two write tags is free; when the unit takes it
// (wr_gnt_i) its RAM word is read into the RAM's read register, where wr_data_o holds it from
// the next cycle until the next grant, and the line's slot is free again; the tag stays busy
// until the write is answered. An entry that arrives when len lines have been written sets the
// overflow flag and is not recorded.
// Latency: a line is offered the cycle after it closes. Handshakes: entry_valid_i/entry_ready_o
// and close_valid_i/close_ready_o, valid/ready; wr_valid_o/wr_gnt_i; answers always taken.
`include "axl_assert.svh"

module axl_lpf_wrbuf (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Control from the engine
    input logic clear_i,  // restart at start_line_i with an empty open line
    input logic [axl_lpf_pkg::ListLenW-1:0] start_line_i,  // next list line to write
    input axl_lpf_pkg::axl_lpf_buf_t buf_i,  // the recorded list buffer
    // Entries
    input logic entry_valid_i,  // an entry to record
    output logic entry_ready_o,  // it is taken (written, or lost to the overflow)
    input logic [axl_lpf_pkg::EntryW-1:0] entry_i,  // its value
    // Close of the open line
    input logic close_valid_i,  // close the open line (pause, stop)
    input logic close_end_i,  // stop: with the end mark
    output logic close_ready_o,  // the close is done in this cycle
    // List write request
    output logic wr_valid_o,  // a closed line is offered
    output logic [axl_pkg::LineAddrW-1:0] wr_line_o,  // its line address
    output logic wr_tag_o,  // its write tag (request tag)
    input logic wr_gnt_i,  // the write is taken
    output logic [axl_pkg::LineBits-1:0] wr_data_o,  // its data, from the cycle after wr_gnt_i
    // List write answer
    input logic rsp_valid_i,  // answer of a list write of this engine
    input logic rsp_tag_i,  // its write tag
    input logic rsp_err_i,  // answered SLVERR or DECERR
    output logic err_valid_o,  // strobe: a list write failed
    output logic [axl_pkg::LineAddrW-1:0] err_line_o,  // its line address
    // Status
    output logic rec_o,  // strobe: an entry was written
    output logic ovf_o,  // an entry found the list full
    output logic [axl_lpf_pkg::ListLenW-1:0] rec_line_o,  // next list line to write
    output logic busy_o,  // a line is closed and not yet taken, or a write is not yet answered
    output logic inflight_o  // a list write is taken and not yet acknowledged
);

  import axl_pkg::*;
  import axl_lpf_pkg::*;

  localparam int unsigned NumSlots = ListWrLines;
  localparam logic [SlotW-1:0] LastIdx = SlotW'(EntriesPerLine - 1);

  logic [NumSlots-1:0] pend_q;  // closed, not yet taken
  logic [NumSlots-1:0][LineAddrW-1:0] sline_q;  // line address of the slot's line
  logic [NumSlots-1:0] tag_busy_q;  // write tag taken, not yet answered
  logic [NumSlots-1:0][LineAddrW-1:0] tag_line_q;  // line address of the tag's write
  logic wtag_q;  // tag of the next write
  logic oslot_q;  // slot of the open line
  logic [SlotW-1:0] oidx_q;  // entries in the open line
  logic wnext_q;  // next slot to offer
  logic [ListLenW-1:0] rline_q;  // list line index of the open line
  logic [LineAddrW-1:0] raddr_q;  // its line address
  logic ovf_q;

  logic list_full;  // len lines have been written
  logic ofree;  // the open line's slot is free
  logic e_take;  // an entry is taken
  logic e_write;  // and written
  logic e_close;  // it is the line's 21st entry
  logic c_nop;  // the close has nothing to write
  logic c_take;  // a close is done
  logic c_write;  // and writes
  logic close;  // the open line closes in this cycle
  logic last_line;  // the open line is line len - 1

  assign list_full = (rline_q == buf_i.len);
  assign last_line = (rline_q == (buf_i.len - LenOne));
  assign ofree = !pend_q[oslot_q];
  assign entry_ready_o = list_full || ovf_q || ofree;
  assign e_take = entry_valid_i && entry_ready_o;
  assign e_write = e_take && !list_full && !ovf_q;
  assign e_close = e_write && (oidx_q == LastIdx);
  assign c_nop = (oidx_q == '0) && (!close_end_i || list_full);
  assign close_ready_o = c_nop || ofree;
  assign c_take = close_valid_i && close_ready_o;
  assign c_write = c_take && !c_nop;
  assign close = e_close || c_write;

  // ---------------------------------------------------------------------------------------------
  // RAM write: entry bytes, whole line for a first entry or an empty end line, header at close
  // ---------------------------------------------------------------------------------------------
  logic [LineBits-1:0] wdata;
  logic [LineBytes-1:0] wbe;
  logic [7:0] hdr;

  always_comb begin : p_hdr
    hdr = '0;
    hdr[CountW-1:0] = e_close ? CountW'(EntriesPerLine) : oidx_q;
    hdr[HdrEndBit] = last_line || (c_write && close_end_i);
  end

  always_comb begin : p_wdata
    wdata = '0;
    wbe   = '0;
    if (e_write) begin
      for (int unsigned p = 0; p < EntriesPerLine; p++) begin
        if (oidx_q == SlotW'(p)) begin
          wdata[p*EntryW+:EntryW] = entry_i;
          wbe[p*EntryBytes+:EntryBytes] = '1;
        end
      end
      if (oidx_q == '0) wbe = '1;
    end else if (c_write && (oidx_q == '0)) begin
      wbe = '1;
    end
    if (close) begin
      wdata[HdrByte*8+:8] = hdr;
      wbe[HdrByte] = 1'b1;
    end
  end

  axl_ram_2p_be #(
      .Width(LineBits),
      .Depth(NumSlots)
  ) u_buf (
      .clk_i  (clk_i),
      .test_mode_i(test_mode_i),
      .we_i   (e_write || c_write),
      .waddr_i(oslot_q),
      .wdata_i(wdata),
      .wbe_i  (wbe),
      .re_i   (wr_gnt_i),
      .raddr_i(wnext_q),
      .rdata_o(wr_data_o)
  );

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      pend_q     <= '0;
      tag_busy_q <= '0;
      wtag_q     <= 1'b0;
      oslot_q    <= 1'b0;
      oidx_q     <= '0;
      wnext_q    <= 1'b0;
      rline_q    <= '0;
      ovf_q      <= 1'b0;
    end else if (clear_i) begin
      pend_q     <= '0;
      tag_busy_q <= '0;
      wtag_q     <= 1'b0;
      oslot_q    <= 1'b0;
      oidx_q     <= '0;
      wnext_q    <= 1'b0;
      rline_q    <= start_line_i;
      ovf_q      <= 1'b0;
    end else begin
      if (e_take && (list_full || ovf_q)) ovf_q <= 1'b1;
      if (e_write) oidx_q <= oidx_q + SlotOne;
      if (close) begin
        pend_q[oslot_q] <= 1'b1;
        oslot_q <= !oslot_q;
        oidx_q <= '0;
        rline_q <= rline_q + LenOne;
      end
      if (wr_gnt_i) begin
        pend_q[wnext_q] <= 1'b0;
        tag_busy_q[wtag_q] <= 1'b1;
        wnext_q <= !wnext_q;
        wtag_q <= !wtag_q;
      end
      if (rsp_valid_i) tag_busy_q[rsp_tag_i] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : p_data
    if (clear_i) begin
      raddr_q <= buf_i.base[AddrW-1:OffW] + LineAddrW'(start_line_i);
    end else if (close) begin
      raddr_q <= raddr_q + LineOne;
    end
    if (close) sline_q[oslot_q] <= raddr_q;
    if (wr_gnt_i) tag_line_q[wtag_q] <= sline_q[wnext_q];
  end

  assign wr_valid_o = pend_q[wnext_q] && !tag_busy_q[wtag_q];
  assign wr_line_o = sline_q[wnext_q];
  assign wr_tag_o = wtag_q;
  assign err_valid_o = rsp_valid_i && rsp_err_i;
  assign err_line_o = tag_line_q[rsp_tag_i];
  assign rec_o = e_write;
  assign ovf_o = ovf_q;
  assign rec_line_o = rline_q;
  assign busy_o = (pend_q != '0) || (tag_busy_q != '0);
  assign inflight_o = (tag_busy_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_slots, ListWrLines == 2, "the record buffer uses two slots in turn")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT(a_idx_bound, oidx_q <= LastIdx)
  `AXL_ASSERT_NEVER(a_entry_and_close, entry_valid_i && close_valid_i)
  `AXL_ASSERT(a_gnt_offered, wr_gnt_i |-> wr_valid_o)
  `AXL_ASSERT(a_rsp_out, rsp_valid_i |-> tag_busy_q[rsp_tag_i])
  `AXL_ASSERT(a_close_free, close |-> ofree)
  // The list buffer may be reprogrammed between passes: the bound holds while the engine records.
  `AXL_ASSERT(a_line_bound, (e_take || c_take) |-> (rline_q <= buf_i.len))
  `AXL_ASSERT_HANDSHAKE(a_entry_stable, entry_valid_i, entry_ready_o, entry_i)
  `AXL_ASSERT_KNOWN(a_known_valid, {wr_valid_o, err_valid_o, entry_ready_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
