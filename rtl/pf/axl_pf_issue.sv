// Prefetch issue: eligibility (I1), choice of one line and one budget slot (I2), per-bank
// credits, re-issue of dropped lines, the request output, and slot release on responses.
//
// I1 registers, per stream, whether it may issue its next line (valid, not held, not done, its
// partition enabled, the line's page below the top of the address space and outside the
// scratchpad window in use, in reach of its run-ahead) and the line's bank (crossbar hash); per
// slot, whether its line is in the window or its partition disabled (blocked). A bank has a
// credit when this unit's prefetches outstanding there are below NumMshr - reserve and its
// registered free MSHR count is above the reserve. I2 first re-issues a waiting, unblocked slot
// whose bank has a credit; else it picks one candidate stream round-robin (eligible, not written
// by the update stage now or last cycle, not issued last cycle, its I1 bank with a credit) and
// the lowest free slot below the budget in use. Nothing is issued in the cycle after the window,
// hash or partition enables change, nor while a new window waits for the spill register (which
// holds axl_pf_req_t; constant fields are added after it) to empty. A line goes at most
// 1 + MaxReissue times; en_i low releases every waiting slot and detaches every busy one.
// A stream issues at most every other cycle, the unit one line per cycle. A response frees its
// credit one cycle after it arrives, and its slot unless the line waits to go again.
// Latency: I1 to req_valid_o is two cycles. Handshakes: req valid/ready through the spill
// register (req_valid_o from a flop, never dependent on req_ready_i); rsp valid/ready with
// rsp_ready_o always high, since every response has a slot waiting for it.
`include "axl_assert.svh"

module axl_pf_issue #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumStreams = Cfg.NumStreams,  // stream table entries
    localparam int unsigned NumBanks = Cfg.NumBanks,  // banks
    localparam int unsigned WinW = axl_pkg::AddrW - axl_pkg::idx_w(Cfg.CacheBytes)  // window bits
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset
    input logic test_mode_i,  // scan test mode
    input logic en_i,  // prefetch on
    // Register values in use, registered by axl_pf
    // Bank hash; not read with one bank
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0][axl_pkg::HashMaskW-1:0] hash_mask_i,  // bank hash
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WinW-1:0] spm_win_i,  // scratchpad window base, spm_base[AddrW-1:WinLog]
    input logic cfg_new_i,  // hash_mask_i or part_en_i changed at the last edge
    input logic [axl_pkg::MaxParts-1:0] part_en_i,  // partitions that prefetch
    input logic [axl_pf_pkg::CsrReserveW-1:0] reserve_i,  // MSHRs per bank left to demand
    input logic [axl_pf_pkg::DepthW-1:0] budget_i,  // slots in use, 1 to PfBudget
    // Bank state
    input logic [NumBanks-1:0][axl_pkg::MshrIdxW:0] mshr_free_i,  // free
    // Stream table
    input axl_pf_pkg::axl_pf_stream_t [NumStreams-1:0] table_i,  // entries
    input logic [NumStreams-1:0] busy_i,  // written now
    input logic [NumStreams-1:0] alloc_i,  // new stream now
    input logic [NumStreams-1:0] hold_i,  // entry issues nothing for now
    output logic [NumStreams-1:0] issue_o,  // line issued
    output logic [NumStreams-1:0] idle_o,  // none in flight
    // Requests to the crossbar
    output logic req_valid_o,  // request valid
    input logic req_ready_i,  // taken
    output axl_pkg::axl_req_t req_o,  // prefetch
    // Responses from the crossbar
    input logic rsp_valid_i,  // response
    output logic rsp_ready_o,  // always high
    // Only tag and pf_drop are used; src and op are checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input axl_pkg::axl_rsp_t rsp_i  // response
    /* verilator lint_on UNUSEDSIGNAL */
);

  import axl_pkg::*;
  import axl_pf_pkg::*;

  localparam int unsigned Budget = Cfg.PfBudget;  // slots
  localparam int unsigned SlotW = idx_w(Budget);  // slot index, the request tag
  localparam int unsigned StreamW = idx_w(NumStreams);
  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);
  localparam int unsigned BankIdxW = idx_w(NumBanks);
  localparam int unsigned CntW = $clog2(Budget + 1);  // lines in flight of one stream
  localparam int unsigned FreeW = MshrIdxW + 1;  // free MSHR count
  localparam int unsigned CredW = FreeW + 1;  // credit arithmetic, with room for the reserve
  localparam int unsigned WinLog = $clog2(Cfg.CacheBytes);  // scratchpad window size, log2
  localparam int unsigned WinPageLsb = WinLog - OffW - PageOffW;  // its lowest page bit
  localparam int unsigned WinLineLsb = WinLog - OffW;  // its lowest line address bit
  localparam int unsigned ProdW = DepthW + StrideW;  // run-ahead in lines
  localparam logic [CntW-1:0] CntOne = 1;
  localparam logic [DistW-1:0] DistOne = 1;
  localparam logic [PageW-1:0] PageOne = 1;
  localparam logic [PageW:0] PageDistOne = 1;
  localparam logic [LineAddrW-1:0] LineOne = 1;
  localparam logic [CredW-1:0] CredOne = 1;
  localparam logic [ReissueW-1:0] ReissueOne = 1;
  localparam logic [ReissueW-1:0] ReissueMax = ReissueW'(MaxReissue);

  // ---------------------------------------------------------------------------------------------
  // Bank of a line: bank[i] = line[i] ^ ^(line[b+31:b] & hash_mask[i]), as in the crossbar
  // ---------------------------------------------------------------------------------------------
  function automatic logic [BankIdxW-1:0] line_bank(logic [LineAddrW-1:0] la,
                                                    logic [1:0][HashMaskW-1:0] mask);
    // Bits of the record-width bank above the configuration's bank count are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BankW-1:0] hashed;
    /* verilator lint_on UNUSEDSIGNAL */
    hashed = bank_hash(la, mask, BankSelW);
    return hashed[BankIdxW-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scratchpad window in use and the issue block
  // ---------------------------------------------------------------------------------------------
  // spm_q takes a new window only when the spill register is empty, and no request enters it
  // while the registered value differs: a request waiting at the port was chosen under the
  // window it meets at the handshake. In the cycle after spm_q, the hash or the partition
  // enables change, the I1 registers (eligibility, bank, slot block) still hold results of the
  // old value: nothing is issued in that cycle.
  logic [WinW-1:0] spm_q;  // window base in use
  logic            spm_new_q;  // spm_q changed at the last edge
  logic            win_pend;  // a new window waits for the spill register to empty
  logic            spm_load;  // spm_q takes the new window now
  logic            issue_blk;  // no request enters the spill register now

  assign win_pend  = (spm_win_i != spm_q);
  assign spm_load  = win_pend && !req_valid_o;
  assign issue_blk = win_pend || spm_new_q || cfg_new_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_win
    if (!rst_ni) begin
      spm_q     <= '0;
      spm_new_q <= 1'b0;
    end else begin
      if (spm_load) spm_q <= spm_win_i;
      spm_new_q <= spm_load;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Credits per bank
  // ---------------------------------------------------------------------------------------------
  // out_q[k] counts the prefetches sent to bank k and not yet answered. A bank has a credit while
  // out_q[k] < NumMshr - reserve (prefetches never claim more MSHRs than the reserve leaves,
  // however many are still on their way) and its free count, registered, is above the reserve
  // (the level at which the bank drops a prefetch miss). Both read registers only.
  logic [NumBanks-1:0][CredW-1:0] out_q;
  logic [NumBanks-1:0][CredW-1:0] out_d;
  logic [NumBanks-1:0][FreeW-1:0] mshr_free_q;
  logic [NumBanks-1:0]            credit;  // bank k may take one more prefetch
  logic [   CredW-1:0]            credit_lim;  // NumMshr - reserve, zero when the reserve is larger
  logic                           issue;  // a request enters the output register now
  logic [BankIdxW-1:0]            issue_bank;  // its bank
  logic                           rsp_v_q;  // a response is being accounted
  logic [BankIdxW-1:0]            rsp_bank;  // bank of the answered slot

  assign credit_lim = (32'(reserve_i) >= Cfg.NumMshr) ? '0 :
      (CredW'(Cfg.NumMshr) - CredW'(reserve_i));

  for (genvar k = 0; k < NumBanks; k++) begin : gen_credit
    logic inc;  // a prefetch to bank k is issued
    logic dec;  // a prefetch of bank k is answered
    assign inc = issue && (issue_bank == BankIdxW'(unsigned'(k)));
    assign dec = rsp_v_q && (rsp_bank == BankIdxW'(unsigned'(k)));
    assign out_d[k] = out_q[k] + (inc ? CredOne : '0) - (dec ? CredOne : '0);
    assign credit[k] = (out_q[k] < credit_lim) && (CredW'(mshr_free_q[k]) > CredW'(reserve_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_credit
    if (!rst_ni) begin
      out_q       <= '0;
      mshr_free_q <= '0;
    end else begin
      out_q       <= out_d;
      mshr_free_q <= mshr_free_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // I1: eligibility per stream
  // ---------------------------------------------------------------------------------------------
  logic [NumStreams-1:0][     CntW-1:0] inflight_q;  // busy slots per table entry, not detached
  logic [NumStreams-1:0][     CntW-1:0] inflight_d;
  logic [NumStreams-1:0]                elig;
  logic [NumStreams-1:0]                eligible_q;
  logic [NumStreams-1:0][ BankIdxW-1:0] bank_q;  // bank of each stream's next line, in I2
  logic [NumStreams-1:0]                has_credit;  // the next line's bank has a credit

  logic [NumStreams-1:0][LineAddrW-1:0] line;  // next line of each stream
  logic [NumStreams-1:0][    PageW-1:0] line_page;  // its page: the stream's, or the one after
  logic [NumStreams-1:0]                line_wrap;  // the page after the last page: none
  logic [NumStreams-1:0][ BankIdxW-1:0] line_bank_s;  // its bank

  for (genvar s = 0; s < NumStreams; s++) begin : gen_elig
    logic               in_spm;  // the next line's page is in the scratchpad window
    logic [  DistW-1:0] run_dist;  // next - last in the stream's direction, lines
    // The sign bit of the negated stride is known (positive) where it is read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [StrideW-1:0] neg_stride;  // -stride
    /* verilator lint_on UNUSEDSIGNAL */
    logic [StrideW-2:0] mag;  // |stride|
    logic [  ProdW-1:0] reach;  // run-ahead in lines: depth * |stride|
    logic               in_reach;  // next line inside the run-ahead
    // The increment runs from the table's flops, beside the run-ahead product, and feeds only
    // the I1 registers and, selected by the grant, the request's and the slot's line registers.
    assign {line_wrap[s], line_page[s]} = {1'b0, table_i[s].page} +
        (table_i[s].crossed ? {1'b0, PageOne} : '0);
    assign line[s] = {line_page[s], table_i[s].next};
    if (NumBanks > 1) begin : gen_hash
      assign line_bank_s[s] = line_bank(line[s], hash_mask_i);
    end else begin : gen_one_bank
      assign line_bank_s[s] = '0;
    end
    assign in_spm = (line_page[s][PageW-1:WinPageLsb] == spm_q);
    // A crossed pointer (ascending only) is PageLines further from the demand pointer.
    assign run_dist = table_i[s].stride[StrideW-1] ?
        ({2'b00, table_i[s].last} - {2'b00, table_i[s].next}) :
        ({1'b0, table_i[s].crossed, table_i[s].next} - {2'b00, table_i[s].last});
    assign neg_stride = -table_i[s].stride;
    assign mag = table_i[s].stride[StrideW-1] ? neg_stride[StrideW-2:0] :
        table_i[s].stride[StrideW-2:0];
    assign reach = ProdW'(table_i[s].depth) * ProdW'(mag);
    // A stream that is not confirmed issues the one line after its first event only.
    assign in_reach = table_i[s].conf ? (!run_dist[DistW-1] && (ProdW'(run_dist) <= reach)) :
        (run_dist == DistOne);
    // Read in I2 from the bank registered in I1; the line has not changed when the stream is a
    // candidate (see cand).
    assign has_credit[s] = credit[bank_q[s]];
    assign elig[s] = en_i && table_i[s].valid && !table_i[s].done && !hold_i[s] &&
        part_en_i[table_i[s].part] && !line_wrap[s] && !in_spm && in_reach;
    assign idle_o[s] = (inflight_q[s] == '0);
  end

  // ---------------------------------------------------------------------------------------------
  // I2: re-issue or stream and slot choice
  // ---------------------------------------------------------------------------------------------
  logic [NumStreams-1:0] busy_prev_q;  // written by U last cycle
  logic [NumStreams-1:0] issued_q;  // entry issued last cycle
  logic [NumStreams-1:0] cand;
  logic [NumStreams-1:0] gnt;
  logic [StreamW-1:0] gnt_idx;
  logic gnt_valid;
  logic [Budget-1:0] slot_free_q;
  logic [Budget-1:0] slot_free_d;
  logic [Budget-1:0] slot_use;  // slots below the budget in use
  logic [SlotW-1:0] slot_idx;
  logic slot_any;
  logic [Budget-1:0] retry_q;  // slot waits to issue its line again
  logic [Budget-1:0] retry_d;
  logic [Budget-1:0] retry_go;  // waiting, not blocked, its bank with a credit
  logic [Budget-1:0] retry_rel;  // waiting and blocked: released
  logic [SlotW-1:0] retry_idx;
  logic retry_any;
  logic [SlotW-1:0] rel_idx;
  logic rel_any;
  logic [Budget-1:0] slot_det_q;  // slot issued before the unit was last off: no entry's
  logic [Budget-1:0] slot_det_d;
  logic [Budget-1:0] slot_blk_q;  // slot's line in the window, or its partition disabled
  logic [Budget-1:0] slot_blk_d;
  logic [Budget-1:0][ReissueW-1:0] slot_try_q;  // re-issues of each slot's line
  logic [Budget-1:0][ReissueW-1:0] slot_try_d;
  logic [Budget-1:0][LineAddrW-1:0] slot_line_q;  // line of each slot
  logic [Budget-1:0][BankIdxW-1:0] slot_bank_q;  // bank of each slot's line
  logic [Budget-1:0][PartW-1:0] slot_part_q;  // partition of each slot's stream
  axl_pf_hint_e [Budget-1:0] slot_hint_q;  // hint of each slot's stream
  logic issue_retry;  // a dropped line goes again
  logic issue_new;  // a stream's next line goes
  logic release_one;  // a blocked waiting slot is freed
  logic spill_ready;
  axl_pf_req_t req_d;  // request entering the output register
  axl_pf_req_t req_q;  // request in the output register
  // The winner's line comes from line[]; its other fields but part and hint are read by the
  // assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  axl_pf_stream_t win;  // winning entry
  /* verilator lint_on UNUSEDSIGNAL */

  assign cand = eligible_q & ~busy_i & ~busy_prev_q & ~issued_q & has_credit;

  // Two encoders over the waiting slots: the lowest that may go again, and the lowest blocked
  // one, released in a cycle without a response (the response takes the release port then).
  for (genvar i = 0; i < Budget; i++) begin : gen_slot_use
    assign slot_use[i]  = (unsigned'(i) < 32'(budget_i));
    assign retry_go[i]  = retry_q[i] && !slot_blk_q[i] && credit[slot_bank_q[i]];
    assign retry_rel[i] = retry_q[i] && slot_blk_q[i];
  end

  axl_rr_arb #(
      .N(NumStreams)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cand),
      .advance_i  (issue_new),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  axl_prio_enc #(
      .N(Budget)
  ) u_slot (
      .in_i   (slot_free_q & slot_use),
      .idx_o  (slot_idx),
      .valid_o(slot_any)
  );

  axl_prio_enc #(
      .N(Budget)
  ) u_retry (
      .in_i   (retry_go),
      .idx_o  (retry_idx),
      .valid_o(retry_any)
  );

  axl_prio_enc #(
      .N(Budget)
  ) u_rel (
      .in_i   (retry_rel),
      .idx_o  (rel_idx),
      .valid_o(rel_any)
  );

  // A re-issue goes first: its line was due before any line a stream would issue now.
  assign issue_retry = en_i && !issue_blk && retry_any && spill_ready;
  assign issue_new   = en_i && !issue_blk && !retry_any && gnt_valid && slot_any && spill_ready;
  assign issue       = issue_retry || issue_new;
  assign release_one = en_i && rel_any && !rsp_v_q;
  assign issue_o     = issue_new ? gnt : '0;
  assign win         = table_i[gnt_idx];
  // The bank of a new line is the one registered in I1, not a hash of the line in I2.
  assign issue_bank  = issue_retry ? slot_bank_q[retry_idx] : bank_q[gnt_idx];

  always_comb begin : p_req
    req_d = '0;
    if (issue_retry) begin
      req_d.line           = slot_line_q[retry_idx];
      req_d.tag[SlotW-1:0] = retry_idx;
      req_d.part           = slot_part_q[retry_idx];
      req_d.pf_hint        = slot_hint_q[retry_idx];
    end else begin
      req_d.line           = line[gnt_idx];
      req_d.tag[SlotW-1:0] = slot_idx;
      req_d.part           = win.part;
      req_d.pf_hint        = win.hint;
    end
  end

  // The output register holds the varying fields only; the constant ones are added after it.
  axl_spill_reg #(
      .Width($bits(axl_pf_req_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (issue),
      .in_ready_o (spill_ready),
      .in_data_i  (req_d),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o (req_q)
  );

  always_comb begin : p_req_out
    req_o         = '0;
    req_o.op      = AXL_OP_PREFETCH;
    req_o.src     = AXL_SRC_PF;
    req_o.qos     = '0;
    req_o.alloc   = 1'b1;
    req_o.addr    = {req_q.line, OffW'(0)};
    req_o.tag     = req_q.tag;
    req_o.part    = req_q.part;
    req_o.pf_hint = req_q.pf_hint;
  end

  // ---------------------------------------------------------------------------------------------
  // Responses and slot accounting
  // ---------------------------------------------------------------------------------------------
  logic                               rsp_drop_q;  // the bank dropped the answered prefetch
  logic [     SlotW-1:0]              rsp_slot_q;
  logic [    Budget-1:0][StreamW-1:0] slot_stream_q;  // entry that issued each slot
  logic                               rsp_wait;  // the answered slot waits to go again
  logic                               rsp_free;  // the answer frees its slot
  logic                               dec_v;  // an entry's lines in flight fall by one now
  logic [     SlotW-1:0]              dec_slot;  // the slot freed for it
  logic [   StreamW-1:0]              dec_stream;
  logic [NumStreams-1:0]              free_dec;  // entry whose slot is freed

  assign rsp_ready_o = 1'b1;
  assign rsp_bank = slot_bank_q[rsp_slot_q];
  // A dropped line waits to go again while the unit is on, its slot belongs to an entry and its
  // re-issues are not used up; every other answer frees the slot.
  assign rsp_wait    = rsp_v_q && rsp_drop_q && en_i && !slot_det_q[rsp_slot_q] &&
      (slot_try_q[rsp_slot_q] != ReissueMax);
  assign rsp_free = rsp_v_q && !rsp_wait;
  // One slot of an entry is freed per cycle at most: an answer, else a release. A detached slot
  // counts for no entry.
  assign dec_slot = rsp_v_q ? rsp_slot_q : rel_idx;
  assign dec_v = (rsp_free && !slot_det_q[rsp_slot_q]) || release_one;
  assign dec_stream = slot_stream_q[dec_slot];

  for (genvar s = 0; s < NumStreams; s++) begin : gen_cnt
    assign free_dec[s] = dec_v && (dec_stream == StreamW'(unsigned'(s)));
    // Off: every busy slot is detached, so no entry has a line in flight.
    assign inflight_d[s] = !en_i ? '0 :
        (inflight_q[s] + (issue_o[s] ? CntOne : '0) - (free_dec[s] ? CntOne : '0));
  end

  // An issue takes a free slot (or re-issues a waiting one), an answer names a busy slot that is
  // not waiting, and a release a waiting one in a cycle without an answer, so no two writes
  // meet in a slot; a re-issue and the release of a waiting slot never meet either (the first
  // needs the slot unblocked, the second blocked). Off (en_i low, no issue), every waiting slot
  // is released at once and every busy one detached.
  always_comb begin : p_slot_free
    slot_free_d = slot_free_q;
    retry_d     = retry_q;
    slot_det_d  = slot_det_q;
    slot_try_d  = slot_try_q;
    if (issue_new) begin
      slot_free_d[slot_idx] = 1'b0;
      slot_det_d[slot_idx]  = 1'b0;
      slot_try_d[slot_idx]  = '0;
    end
    if (issue_retry) begin
      retry_d[retry_idx]    = 1'b0;
      slot_try_d[retry_idx] = slot_try_q[retry_idx] + ReissueOne;
    end
    if (rsp_wait) retry_d[rsp_slot_q] = 1'b1;
    if (rsp_free) slot_free_d[rsp_slot_q] = 1'b1;
    if (release_one) begin
      slot_free_d[rel_idx] = 1'b1;
      retry_d[rel_idx]     = 1'b0;
    end
    if (!en_i) begin
      slot_free_d = slot_free_d | retry_q;
      retry_d     = '0;
      slot_det_d  = '1;
    end
  end

  // Blocked: the slot's line is in the window in use or its partition is disabled, from the
  // registers of the cycle before (the issue block covers the cycle after either changes). A
  // slot taken now gets a line that is neither, as its stream was eligible.
  for (genvar i = 0; i < Budget; i++) begin : gen_slot_blk
    assign slot_blk_d[i] = (issue_new && (slot_idx == SlotW'(unsigned'(i)))) ? 1'b0 :
        ((slot_line_q[i][LineAddrW-1:WinLineLsb] == spm_q) || !part_en_i[slot_part_q[i]]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      eligible_q  <= '0;
      busy_prev_q <= '0;
      issued_q    <= '0;
      inflight_q  <= '0;
      slot_free_q <= '1;
      retry_q     <= '0;
      slot_det_q  <= '0;
      slot_blk_q  <= '0;
      slot_try_q  <= '0;
      rsp_v_q     <= 1'b0;
    end else begin
      eligible_q  <= elig;
      busy_prev_q <= busy_i;
      issued_q    <= issue_o;
      inflight_q  <= inflight_d;
      slot_free_q <= slot_free_d;
      retry_q     <= retry_d;
      slot_det_q  <= slot_det_d;
      slot_blk_q  <= slot_blk_d;
      slot_try_q  <= slot_try_d;
      rsp_v_q     <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_bank
    if (en_i) bank_q <= line_bank_s;
  end

  always_ff @(posedge clk_i) begin : p_rsp_data
    if (rsp_valid_i) begin
      rsp_slot_q <= rsp_i.tag[SlotW-1:0];
      rsp_drop_q <= rsp_i.pf_drop;
    end
  end

  // A slot's line, bank, owner, partition and hint are written when a stream issues into it and
  // kept for a re-issue. The bank is the winner's I1 bank, so the increment of the line's page
  // reaches only these data registers in I2.
  always_ff @(posedge clk_i) begin : p_slot_data
    if (issue_new) begin
      slot_stream_q[slot_idx] <= gnt_idx;
      slot_line_q[slot_idx]   <= line[gnt_idx];
      slot_bank_q[slot_idx]   <= bank_q[gnt_idx];
      slot_part_q[slot_idx]   <= win.part;
      slot_hint_q[slot_idx]   <= win.hint;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_budget, (Budget >= 1) && (Budget <= (1 << ReqTagW)),
                  "PfBudget must be 1 to 64, slots are request tags")
  `AXL_ELAB_CHECK(gen_chk_mshr, Cfg.NumMshr <= MaxMshr, "NumMshr above the MSHR count width")
  `AXL_ELAB_CHECK(gen_chk_win, WinLog >= OffW + PageOffW,
                  "the scratchpad window must hold whole pages")
  `AXL_ELAB_CHECK(gen_chk_reissue, (1 << ReissueW) > MaxReissue, "ReissueW too narrow")

`ifndef AXL_ASSERT_OFF
  logic [31:0] busy_slots;  // slots in flight or waiting
  logic [31:0] busy_att;  // of them, slots not detached
  logic over_att;  // a busy slot at or above the budget in use is not detached
  logic [31:0] wait_slots;  // slots waiting for a re-issue
  logic [31:0] inflight_sum;  // busy slots counted per entry
  logic [31:0] out_sum;  // prefetches outstanding counted per bank
  logic [NumStreams-1:0][31:0] gen_q;  // allocations of each entry, to tell streams apart
  logic [Budget-1:0][31:0] slot_gen_q;  // generation of the entry when the slot was issued
  logic [Budget-1:0][31:0] slot_sent_q;  // issues of each slot's line, counted here
  axl_pf_stream_t [NumStreams-1:0] tab_prev_q;  // the table one cycle ago
  logic dup_line;  // the line issued now is in flight from the same stream
  logic port_spm;  // the request at the port is in the scratchpad window in use
  logic [PageW:0] win_page_dist;  // page of the issued line less the stream's page, no wrap
  logic [LineAddrW-1:0] win_ahead;  // issued line less the demand line, in the stream's direction
  logic [31:0] win_mag;  // |stride| of the winner
  logic win_asc;  // the winner is a confirmed ascending stream
  logic page_ok;  // the issued line is in the stream's page, or the page after (win_asc)
  logic reach_ok;  // the issued line is inside the winner's run-ahead
  logic fresh_ok;  // the winner's fields that I1 read are those of the cycle before

  always_comb begin : p_chk
    busy_slots   = '0;
    busy_att     = '0;
    over_att     = 1'b0;
    wait_slots   = '0;
    inflight_sum = '0;
    out_sum      = '0;
    dup_line     = 1'b0;
    for (int unsigned i = 0; i < Budget; i++) begin
      busy_slots = busy_slots + 32'(!slot_free_q[i]);
      busy_att   = busy_att + 32'(!slot_free_q[i] && !slot_det_q[i]);
      wait_slots = wait_slots + 32'(retry_q[i]);
      if (!slot_free_q[i] && !slot_det_q[i] && (i >= 32'(budget_i))) over_att = 1'b1;
      if (!slot_free_q[i] && (slot_stream_q[i] == gnt_idx) && (slot_gen_q[i] == gen_q[gnt_idx]) &&
          (slot_line_q[i] == line[gnt_idx])) begin
        dup_line = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NumStreams; s++) begin
      inflight_sum = inflight_sum + 32'(inflight_q[s]);
    end
    for (int unsigned k = 0; k < NumBanks; k++) begin
      out_sum = out_sum + 32'(out_q[k]);
    end
  end

  assign port_spm = (req_o.addr[AddrW-1:WinLog] == spm_q);

  // Whole line addresses and whole page numbers (one bit wider), independent of the pointer
  // encoding of the table and without modular wrap at the top of the address space.
  always_comb begin : p_chk_reach
    logic [LineAddrW-1:0] demand;  // demand line of the winner
    logic [  StrideW-1:0] neg;  // -stride
    neg = -win.stride;
    demand = {win.page, win.last};
    win_page_dist = {1'b0, req_d.line[LineAddrW-1:PageOffW]} - {1'b0, win.page};
    win_asc = win.conf && !win.stride[StrideW-1];
    win_ahead = win.stride[StrideW-1] ? (demand - req_d.line) : (req_d.line - demand);
    win_mag = 32'(win.stride[StrideW-1] ? neg : win.stride);
    page_ok = (win_page_dist == '0) || (win_asc && (win_page_dist == PageDistOne));
    reach_ok = win.conf ? ((win_ahead != '0) && (win_ahead <= LineAddrW'(32'(win.depth) * win_mag)))
        : (win_ahead == LineOne);
  end

  // I1 read these fields of the winner one cycle ago; age and need are not read by I1.
  always_comb begin : p_chk_fresh
    axl_pf_stream_t now_s;  // winner now
    axl_pf_stream_t then_s;  // winner one cycle ago
    now_s = win;
    then_s = tab_prev_q[gnt_idx];
    now_s.age = '0;
    then_s.age = '0;
    now_s.need = '0;
    then_s.need = '0;
    fresh_ok = (now_s == then_s);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_gen
    if (!rst_ni) begin
      gen_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (alloc_i[s]) gen_q[s] <= gen_q[s] + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_chk_slot
    tab_prev_q <= table_i;
    if (issue_new) begin
      slot_gen_q[slot_idx]  <= gen_q[gnt_idx];
      slot_sent_q[slot_idx] <= 32'd1;
    end
    if (issue_retry) slot_sent_q[retry_idx] <= slot_sent_q[retry_idx] + 32'd1;
  end
`endif

  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  // The budget changes at the edge that starts an off cycle; the slots above it are detached at
  // that cycle's end, so the rule holds while the unit is on.
  `AXL_ASSERT_NEVER(a_budget, en_i && over_att)
  `AXL_ASSERT(a_budget_in_use, issue_new |-> (32'(slot_idx) < 32'(budget_i)))
  `AXL_ASSERT(a_slot_count, busy_att == inflight_sum)
  `AXL_ASSERT(a_wait_busy, (retry_q & slot_free_q) == '0)
  `AXL_ASSERT(a_wait_attached, (retry_q & slot_det_q) == '0)
  `AXL_ASSERT(a_off_released, !en_i |=> (retry_q == '0))
  `AXL_ASSERT(a_credit_sum, out_sum + wait_slots == busy_slots)
  for (genvar k = 0; k < NumBanks; k++) begin : gen_chk_credit
    `AXL_ASSERT(a_credit_bound, 32'(out_q[k]) <= Cfg.NumMshr)
  end
  `AXL_ASSERT(a_credit_rule, issue |-> credit[issue_bank])
  if (NumBanks > 1) begin : gen_chk_bank
    `AXL_ASSERT(a_issue_bank, issue_new |-> (bank_q[gnt_idx] == line_bank(req_d.line, hash_mask_i)))
  end
  `AXL_ASSERT(a_rsp_tag_range, rsp_valid_i |-> (32'(rsp_i.tag) < Budget))
  `AXL_ASSERT(a_rsp_slot_busy, rsp_v_q |-> !slot_free_q[rsp_slot_q] && !retry_q[rsp_slot_q])
  `AXL_ASSERT(a_rsp_out, rsp_v_q |-> (out_q[rsp_bank] != '0))
  `AXL_ASSERT(a_rsp_kind,
              rsp_valid_i |-> (rsp_i.src == AXL_SRC_PF) && (rsp_i.op == AXL_OP_PREFETCH))
  `AXL_ASSERT(a_reissue_bound, issue_retry |-> (slot_sent_q[retry_idx] < 1 + MaxReissue))
  `AXL_ASSERT_NEVER(a_no_dup_line, issue_new && dup_line)
  `AXL_ASSERT_NEVER(a_no_spm, req_valid_o && req_ready_i && port_spm)
  `AXL_ASSERT(a_issue_part, issue |-> part_en_i[req_d.part])
  `AXL_ASSERT_NEVER(a_issue_done, issue_new && win.done)
  `AXL_ASSERT(a_issue_page, issue_new |-> page_ok)
  `AXL_ASSERT(a_issue_reach, issue_new |-> reach_ok)
  `AXL_ASSERT(a_issue_fresh, issue_new |-> fresh_ok)
  `AXL_ASSERT(a_issue_cfg, issue |-> $stable(spm_q) && $stable(hash_mask_i) && $stable(part_en_i))
  `AXL_ASSERT_ONEHOT0(a_gnt_onehot, gnt)
  /* verilator lint_on SYNCASYNCNET */

endmodule
