// Memory-side manager: one AXI4 manager port serving the banks k with k[0] == MemIdx (two
// manager ports) or every bank (one manager port). Local bank index l names bank
// {l, MemIdx} or l respectively; every bank-side array below is indexed by l.
//
// Refills (axl_mem_ar, axl_mem_fill): round-robin over the served banks, one WRAP burst of one
// line per refill from the critical beat, ARID = {l, MSHR}, ARQOS/ARPROT of the refill; R beats
// of different IDs may interleave; each goes to its bank in the next cycle with its line position,
// RUSER poison flags and the response merged so far (DECERR over SLVERR over OKAY). A
// refill waits, in a wait table, for every write-back of the same line accepted before it to be
// answered on B; other refills pass it. Write-backs (axl_mem_wb): round-robin over the served
// banks, one INCR burst of one line with the line strobes and WUSER poison flags, AWID = {l,
// 1'b0, write-back index}, AWQOS/AWPROT = csr_i.wb_qos/wb_prot; B returns to the bank as
// axl_wb_ack_t. IDs are unique while outstanding, so the downstream may reorder freely.
// Latency: refill handshake to AR valid one cycle (accept register bypassed), else two or more;
// R handshake to fill beat valid one cycle; write-back handshake to AW valid one cycle and to
// the first W beat two cycles; B to the acknowledgement two cycles. Every AXI output comes from a
// flop. r_ready_o and b_ready_o are high whenever out of reset: neither R nor B ever waits for a
// bank.
`include "axl_assert.svh"

module axl_mem_mgr #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    parameter int unsigned MemIdx = 0,  // manager port index
    localparam int unsigned NumLocal = axl_mem_pkg::mem_local_banks(
        Cfg.NumBanks, Cfg.NumMemPorts
    )  // served banks
) (
    input  logic                                           clk_i,              // clock
    input  logic                                           rst_ni,             // asynchronous reset
    input  logic                                           test_mode_i,        // scan test mode
    // Configuration: wb_qos and wb_prot are used; the other fields are not
    /* verilator lint_off UNUSEDSIGNAL */
    input  axl_pkg::axl_csr_t                              csr_i,              // register values
    /* verilator lint_on UNUSEDSIGNAL */
    // Refill requests from the served banks
    input  logic                     [       NumLocal-1:0] refill_valid_i,     // refill request
    output logic                     [       NumLocal-1:0] refill_ready_o,     // refill accepted
    input  axl_pkg::axl_refill_req_t [       NumLocal-1:0] refill_i,           // line, MSHR
    // Fill beats to the served banks (no ready)
    output logic                     [       NumLocal-1:0] fill_beat_valid_o,  // beat valid
    output axl_pkg::axl_fill_beat_t  [       NumLocal-1:0] fill_beat_o,        // the beat
    // Write-backs from the served banks
    input  logic                     [       NumLocal-1:0] wb_valid_i,         // write-back
    output logic                     [       NumLocal-1:0] wb_ready_o,         // accepted
    input  axl_pkg::axl_wb_req_t     [       NumLocal-1:0] wb_i,               // line, data, strb
    // Write-back acknowledgements to the served banks (always accepted)
    output logic                     [       NumLocal-1:0] wb_ack_valid_o,     // acknowledgement
    output axl_pkg::axl_wb_ack_t     [       NumLocal-1:0] wb_ack_o,           // index, response
    // AXI4 manager port: write address
    output logic                                           aw_valid_o,         // AW valid
    input  logic                                           aw_ready_i,         // AW ready
    output axl_pkg::axl_ax_t                               aw_o,               // AW payload
    // AXI4 manager port: write data
    output logic                                           w_valid_o,          // W valid
    input  logic                                           w_ready_i,          // W ready
    output logic                     [   Cfg.MemDataW-1:0] w_data_o,           // W data
    output logic                     [ Cfg.MemDataW/8-1:0] w_strb_o,           // W strobes
    output logic                     [Cfg.MemDataW/64-1:0] w_poison_o,         // WUSER poison
    output logic                                           w_last_o,           // W last
    // AXI4 manager port: write response
    input  logic                                           b_valid_i,          // B valid
    output logic                                           b_ready_o,          // B ready
    input  axl_pkg::axl_b_t                                b_i,                // B ID, response
    // AXI4 manager port: read address
    output logic                                           ar_valid_o,         // AR valid
    input  logic                                           ar_ready_i,         // AR ready
    output axl_pkg::axl_ax_t                               ar_o,               // AR payload
    // AXI4 manager port: read data
    input  logic                                           r_valid_i,          // R valid
    output logic                                           r_ready_o,          // R ready
    input  logic                     [   Cfg.MemDataW-1:0] r_data_i,           // R data
    input  axl_pkg::axl_r_meta_t                           r_i,                // R ID, resp, last
    input  logic                     [Cfg.MemDataW/64-1:0] r_poison_i          // RUSER poison
);

  import axl_pkg::*;

  localparam int unsigned LbW = idx_w(NumLocal);
  localparam int unsigned MshrW = idx_w(Cfg.NumMshr);
  localparam int unsigned BeatW = idx_w(cfg_mem_beats(Cfg));
  localparam int unsigned TblDepth = axl_mem_pkg::mem_wb_track(
      Cfg.NumBanks, Cfg.NumMemPorts, axl_pkg::cfg_wb_out(Cfg)
  );

  logic [LineAddrW-1:0] chk_line;  // line of the refill being accepted
  logic [ TblDepth-1:0] chk_match;  // outstanding write-backs of that line
  logic [ TblDepth-1:0] wbt_retire;  // write-backs answered on B in this cycle
  logic                 init_valid;
  logic [      LbW-1:0] init_bank;
  logic [    MshrW-1:0] init_mshr;
  logic [    BeatW-1:0] init_beat;

  axl_mem_ar #(
      .Cfg   (Cfg),
      .MemIdx(MemIdx)
  ) u_ar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .refill_valid_i(refill_valid_i),
      .refill_ready_o(refill_ready_o),
      .refill_i      (refill_i),
      .chk_line_o    (chk_line),
      .chk_match_i   (chk_match),
      .wbt_retire_i  (wbt_retire),
      .init_valid_o  (init_valid),
      .init_bank_o   (init_bank),
      .init_mshr_o   (init_mshr),
      .init_beat_o   (init_beat),
      .ar_valid_o    (ar_valid_o),
      .ar_ready_i    (ar_ready_i),
      .ar_o          (ar_o)
  );

  axl_mem_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (test_mode_i),
      .init_valid_i     (init_valid),
      .init_bank_i      (init_bank),
      .init_mshr_i      (init_mshr),
      .init_beat_i      (init_beat),
      .r_valid_i        (r_valid_i),
      .r_ready_o        (r_ready_o),
      .r_data_i         (r_data_i),
      .r_i              (r_i),
      .r_poison_i       (r_poison_i),
      .fill_beat_valid_o(fill_beat_valid_o),
      .fill_beat_o      (fill_beat_o)
  );

  axl_mem_wb #(
      .Cfg   (Cfg),
      .MemIdx(MemIdx)
  ) u_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .wb_valid_i    (wb_valid_i),
      .wb_ready_o    (wb_ready_o),
      .wb_i          (wb_i),
      .wb_ack_valid_o(wb_ack_valid_o),
      .wb_ack_o      (wb_ack_o),
      .wb_qos_i      (csr_i.wb_qos),
      .wb_prot_i     (csr_i.wb_prot),
      .chk_line_i    (chk_line),
      .chk_match_o   (chk_match),
      .wbt_retire_o  (wbt_retire),
      .aw_valid_o    (aw_valid_o),
      .aw_ready_i    (aw_ready_i),
      .aw_o          (aw_o),
      .w_valid_o     (w_valid_o),
      .w_ready_i     (w_ready_i),
      .w_data_o      (w_data_o),
      .w_strb_o      (w_strb_o),
      .w_poison_o    (w_poison_o),
      .w_last_o      (w_last_o),
      .b_valid_i     (b_valid_i),
      .b_ready_o     (b_ready_o),
      .b_i           (b_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "Cfg is not a legal configuration")
  `AXL_ELAB_CHECK(gen_chk_idx, MemIdx < Cfg.NumMemPorts, "MemIdx must be below NumMemPorts")
  `AXL_ELAB_CHECK(gen_chk_split, NumLocal * Cfg.NumMemPorts == Cfg.NumBanks,
                  "the banks must divide evenly among the manager ports")
  `AXL_ELAB_CHECK(gen_chk_local, NumLocal <= (1 << BankW), "local bank index exceeds its field")
  `AXL_ELAB_CHECK(gen_chk_mshr, Cfg.NumMshr <= (1 << MshrIdxW), "MSHR index exceeds its field")
  `AXL_ELAB_CHECK(gen_chk_wb, cfg_wb_out(Cfg) <= (1 << WbIdxW),
                  "write-back index exceeds its field")

`ifndef AXL_ASSERT_OFF
  // One refill per line outstanding: a refill is accepted only for a line that has no refill
  // between acceptance and its last beat, so refills of one line never reorder on the port and the
  // wait table never holds two refills of one line. Kept per (local bank, MSHR) for the check.
  logic [NumLocal-1:0][Cfg.NumMshr-1:0]                chk_busy_q;
  logic [NumLocal-1:0][Cfg.NumMshr-1:0][LineAddrW-1:0] chk_line_q;
  logic [NumLocal-1:0][Cfg.NumMshr-1:0]                chk_same_line;

  for (genvar l = 0; l < NumLocal; l++) begin : gen_chk_line
    for (genvar m = 0; m < Cfg.NumMshr; m++) begin : gen_mshr
      logic set;
      logic done;
      assign set = init_valid && (init_bank == LbW'(unsigned'(l)))
          && (init_mshr == MshrW'(unsigned'(m)));
      assign done = fill_beat_valid_o[l] && fill_beat_o[l].last
          && (fill_beat_o[l].mshr == MshrIdxW'(unsigned'(m)));
      assign chk_same_line[l][m] = chk_busy_q[l][m] && (chk_line_q[l][m] == chk_line);
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_line
        if (!rst_ni) begin
          chk_busy_q[l][m] <= 1'b0;
          chk_line_q[l][m] <= '0;
        end else if (set) begin
          chk_busy_q[l][m] <= 1'b1;
          chk_line_q[l][m] <= chk_line;
        end else if (done) begin
          chk_busy_q[l][m] <= 1'b0;
        end
      end
    end
  end
  `AXL_ASSERT_NEVER(a_one_refill_per_line, init_valid && (|chk_same_line))
  `AXL_ASSERT_KNOWN(a_known_axi, {aw_valid_o, w_valid_o, b_ready_o, ar_valid_o, r_ready_o})
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
