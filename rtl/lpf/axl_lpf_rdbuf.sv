// List read-ahead of one list engine: list line reads, the line store, header check, unpacker.
//
// Up to ListRdLines list lines are in flight or held, in two slots used in turn; a read is
// offered (rd_valid_o) while a slot is free, the list has lines left and run_i is high. The
// answer's line is written into the line store (axl_ram_2p) and its header and error flags into
// flops. The unpacker takes the slots in line order: it checks the line (error, poison, header)
// only when it reaches it, reads the line once from the store, and moves its entries one per
// cycle into the U1 register, from which the entry (with its bank and scratchpad flag) is pushed
// into the engine's ring. The list ends after the first line with the end mark, or after line
// len - 1. Latency: an answer's first entry is on push_valid_o three cycles after rsp_valid_i.
// Handshakes: rd_valid_o/rd_gnt_i (the unit takes the read into its output register); push
// valid/ready; responses always taken. clear_i (a quiet engine only) restarts at start_line_i.
`include "axl_assert.svh"

module axl_lpf_rdbuf #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway  // configuration
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic test_mode_i,  // scan test mode
    // Control from the engine
    input logic clear_i,  // drop every line and restart at start_line_i, start_slot_i
    input logic [axl_lpf_pkg::ListLenW-1:0] start_line_i,  // first list line
    input logic [axl_lpf_pkg::SlotW-1:0] start_slot_i,  // entries of the first line to skip
    input axl_lpf_pkg::axl_lpf_buf_t buf_i,  // the replayed list buffer
    input logic run_i,  // list reads may be offered
    input logic [axl_lpf_pkg::PageW-1:0] win_lo_i,  // first page of the window
    // Only hash_mask and spm_base of the register values are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_csr_t csr_i,  // register values
    /* verilator lint_on UNUSEDSIGNAL */
    // List read request
    output logic rd_valid_o,  // a list read is offered
    output logic [axl_pkg::LineAddrW-1:0] rd_line_o,  // its line address
    output logic rd_slot_o,  // its line slot (request tag)
    input logic rd_gnt_i,  // the read is taken
    // List read answer
    input logic rsp_valid_i,  // answer of a list read of this engine
    input logic rsp_slot_i,  // its line slot
    // Only resp, rdata and poison of the answer are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_rsp_t rsp_i,  // the answer
    /* verilator lint_on UNUSEDSIGNAL */
    // Errors
    output logic err_valid_o,  // strobe: the unpacker reached a line in error
    output axl_lpf_pkg::axl_lpf_err_e err_o,  // its kind
    output logic [axl_pkg::LineAddrW-1:0] err_line_o,  // its line address
    // Entries toward the ring
    output logic push_valid_o,  // an entry is offered
    input logic push_ready_i,  // the ring takes it
    output axl_lpf_pkg::axl_lpf_ring_t push_o,  // the entry
    // Status
    output logic done_o,  // every entry of the list has been pushed
    output logic [axl_lpf_pkg::ListLenW-1:0] next_line_o,  // position of the next entry: line
    output logic [axl_lpf_pkg::SlotW-1:0] next_slot_o,  // and entry index
    output logic busy_o,  // a list read is in flight
    output logic unpack_o  // entries of an answered line are still to be pushed
);

  import axl_pkg::*;
  import axl_lpf_pkg::*;

  localparam int unsigned NumSlots = ListRdLines;
  localparam int unsigned SpmW = $clog2(Cfg.CacheBytes);  // scratchpad window offset bits
  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);
  localparam logic [CountW-1:0] FullCount = CountW'(EntriesPerLine);

  // ---------------------------------------------------------------------------------------------
  // Line slots
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] issued_q;  // read sent, answer not yet here
  logic [NumSlots-1:0] full_q;  // answer here, line not yet unpacked
  logic [NumSlots-1:0][LineAddrW-1:0] sline_q;  // line address of the slot's read
  logic [NumSlots-1:0][ListLenW-1:0] sidx_q;  // list line index of the slot
  logic [NumSlots-1:0][CountW-1:0] scount_q;  // header count of the answer
  logic [NumSlots-1:0] send_q;  // header end mark of the answer
  axl_lpf_err_e [NumSlots-1:0] serr_q;  // error of the answer
  logic wslot_q;  // slot of the next read
  logic [LineAddrW-1:0] rline_q;  // line address of the next read
  logic [ListLenW-1:0] ridx_q;  // list line index of the next read
  logic rstop_q;  // no more reads: the list's last line was read or its end was seen

  // ---------------------------------------------------------------------------------------------
  // Unpacker state
  // ---------------------------------------------------------------------------------------------
  logic uslot_q;  // slot being unpacked
  logic uload_q;  // the line store's read data holds the slot's line
  logic [SlotW-1:0] uidx_q;  // next entry of that line
  logic udone_q;  // the list's end was reached
  logic ustop_q;  // an error was reported: nothing more is unpacked
  logic u1_valid_q;  // U1 holds an entry
  logic [EntryW-1:0] u1_value_q;
  logic [ListLenW-1:0] u1_line_q;
  logic [SlotW-1:0] u1_slot_q;

  logic [LineBits-1:0] store_rdata;
  logic store_re;
  logic slot_free;
  logic u_ready;  // the slot under the unpacker holds a line to decode
  logic u_check;  // the unpacker looks at a new line this cycle
  logic u_err;  // that line is in error
  logic u_empty;  // that line gives no entry (count at or below the first index)
  logic u_take;  // an entry moves into U1
  logic u_last;  // it is the line's last entry
  logic u1_adv;  // U1 is free or its entry is taken
  logic line_end;  // the unpacked line ends the list

  // Header of an answer and its error, highest first: response, poison, format.
  logic [CountW-1:0] a_count;
  logic a_end;
  axl_lpf_err_e a_err;

  assign a_count = rsp_i.rdata[HdrByte*8+:CountW];
  assign a_end   = rsp_i.rdata[HdrByte*8+HdrEndBit];

  always_comb begin : p_a_err
    a_err = LPF_ERR_NONE;
    if (rsp_i.resp != AXL_RESP_OKAY) begin
      a_err = LPF_ERR_RD_RESP;
    end else if (rsp_i.poison != '0) begin
      a_err = LPF_ERR_RD_POISON;
    end else if ((a_count > FullCount) || ((a_count == '0) && !a_end)) begin
      a_err = LPF_ERR_FORMAT;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read offer
  // ---------------------------------------------------------------------------------------------
  assign slot_free = !issued_q[wslot_q] && !full_q[wslot_q];
  assign rd_valid_o = run_i && slot_free && !rstop_q && !ustop_q && !udone_q;
  assign rd_line_o = rline_q;
  assign rd_slot_o = wslot_q;

  // ---------------------------------------------------------------------------------------------
  // Unpacker decisions
  // ---------------------------------------------------------------------------------------------
  assign u_ready = full_q[uslot_q] && !udone_q && !ustop_q;
  assign u_check = u_ready && !uload_q;
  assign u_err = u_check && (serr_q[uslot_q] != LPF_ERR_NONE);
  assign u_empty = (scount_q[uslot_q] <= uidx_q);
  assign u1_adv = !u1_valid_q || push_ready_i;
  // An entry moves when the line is loaded (read data valid) and U1 frees.
  assign u_take = u_ready && uload_q && !u_empty && u1_adv;
  assign u_last = (uidx_q + SlotOne) >= scount_q[uslot_q];
  assign line_end = send_q[uslot_q] || (sidx_q[uslot_q] == (buf_i.len - LenOne));
  // Read the line once: when the unpacker reaches a slot without error that gives entries.
  assign store_re = u_check && !u_err && !u_empty;

  axl_ram_2p #(
      .Width(LineBits),
      .Depth(NumSlots)
  ) u_store (
      .clk_i  (clk_i),
      .test_mode_i(test_mode_i),
      .we_i   (rsp_valid_i),
      .waddr_i(rsp_slot_i),
      .wdata_i(rsp_i.rdata),
      .re_i   (store_re),
      .raddr_i(uslot_q),
      .rdata_o(store_rdata)
  );

  // A line is finished when its last entry moves, or at once when it gives no entry.
  logic u_finish;
  assign u_finish = (u_check && !u_err && u_empty) || (u_take && u_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      issued_q <= '0;
      full_q <= '0;
      wslot_q <= 1'b0;
      rstop_q <= 1'b0;
      uslot_q <= 1'b0;
      uload_q <= 1'b0;
      uidx_q <= '0;
      udone_q <= 1'b0;
      ustop_q <= 1'b0;
      u1_valid_q <= 1'b0;
      ridx_q <= '0;
    end else if (clear_i) begin
      issued_q <= '0;
      full_q <= '0;
      wslot_q <= 1'b0;
      rstop_q <= 1'b0;
      uslot_q <= 1'b0;
      uload_q <= 1'b0;
      uidx_q <= start_slot_i;
      udone_q <= 1'b0;
      ustop_q <= 1'b0;
      u1_valid_q <= 1'b0;
      ridx_q <= start_line_i;
    end else begin
      // Read issue.
      if (rd_gnt_i) begin
        issued_q[wslot_q] <= 1'b1;
        wslot_q <= !wslot_q;
        ridx_q <= ridx_q + LenOne;
        if (ridx_q == (buf_i.len - LenOne)) rstop_q <= 1'b1;
      end
      // Answer.
      if (rsp_valid_i) begin
        issued_q[rsp_slot_i] <= 1'b0;
        full_q[rsp_slot_i]   <= 1'b1;
        if ((a_err == LPF_ERR_NONE) && a_end) rstop_q <= 1'b1;
      end
      // Unpacker.
      if (u_err) ustop_q <= 1'b1;
      if (store_re) uload_q <= 1'b1;
      if (u_take) uidx_q <= uidx_q + SlotOne;
      if (u_finish) begin
        full_q[uslot_q] <= 1'b0;
        uslot_q <= !uslot_q;
        uload_q <= 1'b0;
        uidx_q <= '0;
        if (line_end) udone_q <= 1'b1;
      end
      if (u_take) begin
        u1_valid_q <= 1'b1;
      end else if (push_ready_i) begin
        u1_valid_q <= 1'b0;
      end
    end
  end

  // Addresses, headers and the U1 entry: datapath registers under enables.
  always_ff @(posedge clk_i) begin : p_data
    if (clear_i) begin
      rline_q <= buf_i.base[AddrW-1:OffW] + LineAddrW'(start_line_i);
    end else if (rd_gnt_i) begin
      rline_q <= rline_q + LineOne;
    end
    if (rd_gnt_i) begin
      sline_q[wslot_q] <= rline_q;
      sidx_q[wslot_q]  <= ridx_q;
    end
    if (rsp_valid_i) begin
      scount_q[rsp_slot_i] <= a_count;
      send_q[rsp_slot_i]   <= a_end;
      serr_q[rsp_slot_i]   <= a_err;
    end
    if (u_take) begin
      u1_value_q <= store_rdata[uidx_q*EntryW+:EntryW];
      u1_line_q  <= sidx_q[uslot_q];
      u1_slot_q  <= uidx_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Push: the entry with the bank and the scratchpad flag of its line
  // ---------------------------------------------------------------------------------------------
  // The carry of the window's upper bits: an entry value names a line within 2^24 lines of the
  // window's first line, which may cross a 2^18-page boundary.
  logic [LineAddrW-1:0] u1_line;
  logic [  WinPagesW:0] u1_sum;
  assign u1_sum = {1'b0, u1_value_q[EntryW-1:LinesPerPageW]} + {1'b0, win_lo_i[WinPagesW-1:0]};
  assign u1_line = {
    win_lo_i[PageW-1:WinPagesW] + (PageW - WinPagesW)'(u1_sum[WinPagesW]),
    u1_sum[WinPagesW-1:0],
    u1_value_q[LinesPerPageW-1:0]
  };

  always_comb begin : p_push
    push_o.value = u1_value_q;
    push_o.bank  = bank_hash(u1_line, csr_i.hash_mask, BankSelW);
    push_o.spm   = (u1_line[LineAddrW-1:SpmW-OffW] == csr_i.spm_base[AddrW-1:SpmW]);
    push_o.line  = u1_line_q;
    push_o.slot  = u1_slot_q;
  end

  assign push_valid_o = u1_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Errors and status
  // ---------------------------------------------------------------------------------------------
  assign err_valid_o = u_err;
  assign err_o = serr_q[uslot_q];
  assign err_line_o = sline_q[uslot_q];
  assign done_o = udone_q && !u1_valid_q;
  assign busy_o = (issued_q != '0);
  assign unpack_o = u_ready || u1_valid_q;

  // Position of the next entry to be pushed: the U1 entry, else the unpacker's.
  always_comb begin : p_next
    if (u1_valid_q) begin
      next_line_o = u1_line_q;
      next_slot_o = u1_slot_q;
    end else if (full_q[uslot_q]) begin
      next_line_o = sidx_q[uslot_q];
      next_slot_o = uidx_q;
    end else begin
      // No line under the unpacker: the next entry is the first one of the next line unpacked,
      // that is of the line in the other slot or of the next read; uidx_q holds the entries to
      // skip after a restore.
      next_line_o = issued_q[uslot_q] ? sidx_q[uslot_q] : ridx_q;
      next_slot_o = uidx_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_slots, ListRdLines == 2, "the read-ahead uses two line slots in turn")
  `AXL_ELAB_CHECK(gen_chk_entries, EntriesPerLine * EntryBytes < HdrByte + 1,
                  "entries must leave the header byte free")

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ASSERT(a_rsp_issued, rsp_valid_i |-> issued_q[rsp_slot_i])
  `AXL_ASSERT(a_gnt_offered, rd_gnt_i |-> rd_valid_o)
  `AXL_ASSERT(a_no_overwrite, rd_gnt_i |-> !issued_q[wslot_q] && !full_q[wslot_q])
  `AXL_ASSERT(a_idx_bound, u_take |-> (uidx_q < SlotW'(EntriesPerLine)))
  // An offered entry stays until taken, except at a clear (its position fields are its own; the
  // bank and the scratchpad flag follow the register values).
  `AXL_ASSERT(a_push_stable, push_valid_o && !push_ready_i && !clear_i |=> push_valid_o && $stable
                             ({u1_value_q, u1_line_q, u1_slot_q}))
  `AXL_ASSERT_KNOWN(a_known_valid, {rd_valid_o, push_valid_o, err_valid_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
