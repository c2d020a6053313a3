// Memory-side manager, refill request path: round-robin arbitration among the served banks'
// refill requests, the write-back-before-refill wait, and the AXI read address channel.
//
// An accepted refill enters the accept register together with the set of outstanding
// write-backs of the same line (chk_match_i, compared in axl_mem_wb against its tracking table
// and the write-back accepted in the same cycle); bits clear as those write-backs are answered on
// B (wbt_retire_i). A refill with no bit left goes to the AR spill register; one that still
// waits moves to the wait table (WaitDepth entries), where it waits for its own write-backs
// only, so later refills of other lines pass it. Refills that stopped waiting leave the table
// round-robin, ahead of the accept register. Only when the table is full does a waiting refill
// stay in the accept register and hold the refills behind it. Write-backs accepted after a
// refill are not waited for.
// AR: one WRAP burst of one line, MemDataW wide, from the beat of the critical byte; ARID =
// {local bank index, MSHR index}; ARQOS and ARPROT of the refill request.
// Latency: refill handshake to ar_valid_o one cycle when no write-back blocks it and the accept
// register, the wait table's ready entries and the AR register are empty (the accepted refill
// then bypasses the accept register), else two or more. Throughput:
// one refill per cycle. refill_ready_o depends on refill_valid_i (through the arbiter) and on
// flops only. The accepted refill's assembly slot is announced on init_* in the accept cycle.
`include "axl_assert.svh"

module axl_mem_ar #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned MemIdx = 0,  // manager port index
    localparam int unsigned NumLocal = axl_mem_pkg::mem_local_banks(
        Cfg.NumBanks, Cfg.NumMemPorts
    ),  // served banks
    localparam int unsigned LbW = axl_pkg::idx_w(NumLocal),  // local bank index width
    localparam int unsigned MshrW = axl_pkg::idx_w(Cfg.NumMshr),  // MSHR index width
    localparam int unsigned BeatW = axl_pkg::idx_w(axl_pkg::cfg_mem_beats(Cfg)),  // beat index
    localparam int unsigned TblDepth = axl_mem_pkg::mem_wb_track(
        Cfg.NumBanks, Cfg.NumMemPorts, axl_pkg::cfg_wb_out(Cfg)
    ),  // write-back entries
    localparam int unsigned WaitDepth = (TblDepth < 4) ? TblDepth : 4  // wait table entries
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan test mode
    // Refill requests from the served banks
    input logic [NumLocal-1:0] refill_valid_i,  // refill request
    output logic [NumLocal-1:0] refill_ready_o,  // refill accepted
    input axl_pkg::axl_refill_req_t [NumLocal-1:0] refill_i,  // refill payload
    // Same-line check against outstanding write-backs (axl_mem_wb)
    output logic [axl_pkg::LineAddrW-1:0] chk_line_o,  // line being accepted
    input logic [TblDepth-1:0] chk_match_i,  // write-backs of it
    input logic [TblDepth-1:0] wbt_retire_i,  // answered on B now
    // Line assembly slot of the accepted refill (axl_mem_fill)
    output logic init_valid_o,  // refill accepted
    output logic [LbW-1:0] init_bank_o,  // local bank index
    output logic [MshrW-1:0] init_mshr_o,  // MSHR index
    output logic [BeatW-1:0] init_beat_o,  // critical beat
    // AXI read address channel
    output logic ar_valid_o,  // AR valid
    input logic ar_ready_i,  // AR ready
    output axl_pkg::axl_ax_t ar_o  // AR payload
);

  import axl_pkg::*;

  localparam int unsigned Beats = cfg_mem_beats(Cfg);  // manager beats per line
  localparam int unsigned ByteOffW = $clog2(Cfg.MemDataW / 8);  // byte offset within a beat
  localparam int unsigned PortSelW = axl_mem_pkg::mem_port_sel_w(Cfg.NumMemPorts);
  localparam logic [7:0] BurstLen = 8'(Beats - 1);  // AxLEN of one line
  localparam logic [2:0] BurstSize = 3'(ByteOffW);  // AxSIZE of one beat
  // Normal non-cacheable bufferable: the cache is the last level of caching for this memory.
  localparam logic [3:0] MemAxCache = 4'b0011;

  // ---------------------------------------------------------------------------------------------
  // Arbitration among the served banks
  // ---------------------------------------------------------------------------------------------
  logic [    NumLocal-1:0] arb_gnt;
  logic [         LbW-1:0] arb_idx;
  logic                    arb_valid;
  logic                    accept;  // a refill enters the hold register
  logic                    hold_free;  // the hold register is empty or empties in this cycle
  logic [AddrW-1:ByteOffW] winner_addr;  // beat address of the critical byte
  logic [    MshrIdxW-1:0] winner_mshr;
  logic [        QosW-1:0] winner_qos;
  logic [             2:0] winner_prot;

  axl_rr_arb #(
      .N(NumLocal)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (refill_valid_i),
      .advance_i  (accept),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_idx),
      .gnt_valid_o(arb_valid)
  );

  // The bank field is not needed: the arbiter index is the local bank (checked below).
  assign winner_addr = refill_i[arb_idx].addr[AddrW-1:ByteOffW];
  assign winner_mshr = refill_i[arb_idx].mshr;
  assign winner_qos = refill_i[arb_idx].qos;
  assign winner_prot = refill_i[arb_idx].prot;
  assign accept = arb_valid && hold_free;
  assign refill_ready_o = hold_free ? arb_gnt : '0;
  assign chk_line_o = winner_addr[AddrW-1:OffW];

  assign init_valid_o = accept;
  assign init_bank_o = arb_idx;
  assign init_mshr_o = winner_mshr[MshrW-1:0];
  assign init_beat_o = winner_addr[OffW-1:ByteOffW];

  // ---------------------------------------------------------------------------------------------
  // Accept register: the refill and the write-backs of its line still to be answered
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [MemIdW-1:0] id;
    logic [AddrW-1:0]  addr;  // line address with the critical beat, beat aligned
    logic [QosW-1:0]   qos;
    logic [2:0]        prot;
  } pend_t;

  logic                   hold_valid_d;
  logic                   hold_valid_q;
  logic    [TblDepth-1:0] hold_match_d;  // write-back entries still to be answered
  logic    [TblDepth-1:0] hold_match_q;
  pend_t                  hold_q;
  pend_t                  winner_pend;  // the refill being accepted
  logic                   hold_clear;  // no write-back left to wait for
  logic                   hold_go;  // the refill moves to the AR register
  logic                   hold_park;  // the refill moves to the wait table
  logic                   ar_in_valid;
  logic                   ar_in_ready;
  axl_ax_t                ar_in;
  logic                   wait_free_valid;  // a wait entry is free
  logic                   wait_go;  // a wait entry moves to the AR register
  pend_t                  wait_head;  // the wait entry granted toward AR

  logic                   accept_match;  // the accepted refill has write-backs to wait for
  logic                   accept_go;  // the accepted refill goes to the AR register directly

  assign hold_clear = !(|hold_match_q);
  // A wait entry that stopped waiting goes first: it is older than the accept register's.
  assign hold_go = hold_valid_q && hold_clear && !wait_go && ar_in_ready;
  assign hold_park = hold_valid_q && !hold_clear && wait_free_valid;
  assign hold_free = !hold_valid_q || hold_go || hold_park;

  always_comb begin
    hold_valid_d = hold_valid_q;
    if (accept) begin
      hold_valid_d = !accept_go;
    end else if (hold_go || hold_park) begin
      hold_valid_d = 1'b0;
    end
  end

  // An entry answered in this cycle is not waited for, also when it is matched in this cycle.
  always_comb begin
    hold_match_d = (accept ? chk_match_i : hold_match_q) & ~wbt_retire_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hold_ctrl
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_match_q <= '0;
    end else begin
      hold_valid_q <= hold_valid_d;
      hold_match_q <= hold_match_d;
    end
  end

  always_comb begin
    winner_pend = '0;
    winner_pend.id[MemIdW-1:axl_mem_pkg::IdBankLsb] = BankW'(arb_idx);
    winner_pend.id[axl_mem_pkg::IdBankLsb-1:0] = winner_mshr;
    winner_pend.addr = {winner_addr, ByteOffW'(0)};
    winner_pend.qos = winner_qos;
    winner_pend.prot = winner_prot;
  end

  // Loaded on every acceptance (also a bypassed one, whose copy is not used): the enable does
  // not wait for the same-line compare.
  axl_cg_reg #(
      .Width($bits(pend_t))
  ) u_hold_data (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (accept),
      .d_i        (winner_pend),
      .q_o        (hold_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Wait table: refills that wait for write-backs of their own line
  // ---------------------------------------------------------------------------------------------
  // Refills in the table are of different lines (a bank has one refill per line outstanding,
  // and a line maps to one bank), so they may leave in any order.
  localparam int unsigned WaitIdxW = idx_w(WaitDepth);

  logic  [WaitDepth-1:0]               wait_valid_q;
  logic  [WaitDepth-1:0][TblDepth-1:0] wait_match_q;
  pend_t [WaitDepth-1:0]               wait_q;
  logic  [WaitDepth-1:0]               wait_ready;  // valid and no write-back left
  logic  [WaitDepth-1:0]               wait_gnt;
  logic  [ WaitIdxW-1:0]               wait_gnt_idx;
  logic                                wait_gnt_valid;
  logic  [ WaitIdxW-1:0]               wait_free_idx;
  logic  [WaitDepth-1:0]               wait_alloc;
  logic  [WaitDepth-1:0]               wait_leave;

  axl_prio_enc #(
      .N(WaitDepth)
  ) u_wait_free (
      .in_i   (~wait_valid_q),
      .idx_o  (wait_free_idx),
      .valid_o(wait_free_valid)
  );

  for (genvar e = 0; e < WaitDepth; e++) begin : gen_wait
    assign wait_ready[e] = wait_valid_q[e] && !(|wait_match_q[e]);
    assign wait_alloc[e] = hold_park && (wait_free_idx == WaitIdxW'(unsigned'(e)));
    assign wait_leave[e] = wait_go && wait_gnt[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_wait_ctrl
      if (!rst_ni) begin
        wait_valid_q[e] <= 1'b0;
        wait_match_q[e] <= '0;
      end else begin
        if (wait_alloc[e]) begin
          wait_valid_q[e] <= 1'b1;
          wait_match_q[e] <= hold_match_q & ~wbt_retire_i;
        end else begin
          if (wait_leave[e]) begin
            wait_valid_q[e] <= 1'b0;
          end
          wait_match_q[e] <= wait_match_q[e] & ~wbt_retire_i;
        end
      end
    end

    axl_cg_reg #(
        .Width($bits(pend_t))
    ) u_wait_data (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (wait_alloc[e]),
        .d_i        (hold_q),
        .q_o        (wait_q[e])
    );
  end

  axl_rr_arb #(
      .N(WaitDepth)
  ) u_wait_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wait_ready),
      .advance_i  (wait_go),
      .gnt_o      (wait_gnt),
      .gnt_idx_o  (wait_gnt_idx),
      .gnt_valid_o(wait_gnt_valid)
  );

  assign wait_go   = wait_gnt_valid && ar_in_ready;
  assign wait_head = wait_q[wait_gnt_idx];

  // ---------------------------------------------------------------------------------------------
  // AXI read address register
  // ---------------------------------------------------------------------------------------------
  pend_t ar_src;  // the refill sent toward AR in this cycle

  // Accept-register bypass: a refill accepted while the accept register is empty, no wait entry
  // is ready and the AR register has room, and whose line has no write-back left to wait for
  // (the same check the accept register applies a cycle later), enters the AR register at its
  // acceptance edge. It is the oldest refill that may leave, so the order of the paths above
  // holds. Timing: the same-line compare (arbiter winner against the tracking table) now also
  // drives the AR register's load (its valid input); the payload select below depends on flops
  // and the arbiter only. refill_ready_o does not depend on the compare.
  assign accept_match = |(chk_match_i & ~wbt_retire_i);
  assign accept_go = accept && !hold_valid_q && !wait_gnt_valid && ar_in_ready && !accept_match;

  assign ar_src = wait_gnt_valid ? wait_head : hold_valid_q ? hold_q : winner_pend;
  assign ar_in_valid = wait_gnt_valid || (hold_valid_q && hold_clear) || accept_go;

  always_comb begin
    ar_in       = '0;
    ar_in.id    = ar_src.id;
    ar_in.addr  = ar_src.addr;
    ar_in.len   = BurstLen;
    ar_in.size  = BurstSize;
    ar_in.burst = AXL_BURST_WRAP;
    ar_in.cache = MemAxCache;
    ar_in.prot  = ar_src.prot;
    ar_in.qos   = ar_src.qos;
  end

  axl_spill_reg #(
      .Width($bits(axl_ax_t))
  ) u_ar_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "Cfg is not a legal configuration")
  `AXL_ELAB_CHECK(gen_chk_idx, MemIdx < Cfg.NumMemPorts, "MemIdx must be below NumMemPorts")
  `AXL_ELAB_CHECK(gen_chk_beats, (Beats == 4) || (Beats == 8), "MemDataW must be 64 or 128")
  `AXL_ELAB_CHECK(gen_chk_id, BankW + MshrIdxW <= MemIdW, "read ID layout exceeds MemIdW")

`ifndef AXL_ASSERT_OFF
  for (genvar l = 0; l < NumLocal; l++) begin : gen_chk_bank
    localparam int unsigned GlobalBank = (unsigned'(l) << PortSelW) | MemIdx;
    `AXL_ASSERT(a_refill_bank, refill_valid_i[l] |-> 32'(refill_i[l].bank) == GlobalBank)
    `AXL_ASSERT(a_refill_mshr, refill_valid_i[l] |-> 32'(refill_i[l].mshr) < Cfg.NumMshr)
    `AXL_ASSERT_HANDSHAKE(a_refill_stable, refill_valid_i[l], refill_ready_o[l], refill_i[l])
  end

  `AXL_ASSERT_NEVER(a_go_blocked, hold_go && (|hold_match_q))
  `AXL_ASSERT_NEVER(a_wait_go_blocked, |(wait_leave & ~wait_ready))
  `AXL_ASSERT_NEVER(a_wait_alloc_busy, |(wait_alloc & wait_valid_q))
  `AXL_ASSERT_ONEHOT0(a_wait_alloc_onehot, wait_alloc)
  `AXL_ASSERT_NEVER(a_park_clear, hold_park && hold_clear)
  `AXL_ASSERT(a_ar_one_source, ar_in_valid && ar_in_ready |-> $onehot({wait_go, hold_go, accept_go}
                                                                         ))
  // A refill in the table leaves within WaitDepth transfers of stopping to wait (round robin),
  // and the accept register within WaitDepth transfers of stopping to wait (table first).
  // Every waiting refill waits for its own line's write-backs, each of a different line.
  for (genvar e = 0; e < WaitDepth; e++) begin : gen_chk_wait
    for (genvar f = 0; f < WaitDepth; f++) begin : gen_pair
      if (e < f) begin : gen_lt
        `AXL_ASSERT_NEVER(a_wait_line_unique,
                          wait_valid_q[e] && wait_valid_q[f] && (wait_q[e].addr[AddrW-1:OffW] ==
                          wait_q[f].addr[AddrW-1:OffW]))
      end
    end
  end
  `AXL_ASSERT_HANDSHAKE(a_ar_stable, ar_valid_o, ar_ready_i, ar_o)
  // Burst legality: one line as a WRAP burst of 4 or 8 beats, aligned to the beat size.
  logic ar_legal;
  assign ar_legal = (ar_o.burst == AXL_BURST_WRAP) && (ar_o.len == BurstLen)
      && (ar_o.size == BurstSize) && (ar_o.addr[ByteOffW-1:0] == '0) && !ar_o.lock
      && (ar_o.atop == '0);
  `AXL_ASSERT(a_ar_burst, ar_valid_o |-> ar_legal)
  `AXL_ASSERT_KNOWN(a_known_ctrl, {refill_ready_o, ar_valid_o, init_valid_o})

  // Cover points: a refill parks behind its line's write-back; a later refill passes a parked
  // one; a refill bypasses the accept register; the table is full.
  c_park :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_park);
  c_pass_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_go && (|wait_valid_q));
  c_bypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_go);
  c_wait_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &wait_valid_q);
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
