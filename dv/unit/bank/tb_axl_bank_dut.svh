// Set-up shared by the bank unit testbench bodies (tb_axl_bank_body, tb_axl_bank_ecc_body):
// the signals of every axl_bank port, the instance, the clock, the write observation point and
// the key and address helpers. Included inside a body module after `import axl_pkg::*;`, with
// the module parameters Cfg and BankIdx and the localparam HalfPeriod declared; the body drives
// every input (inj included) and declares cycle, errors and fail().
`ifndef TB_AXL_BANK_DUT_SVH
`define TB_AXL_BANK_DUT_SVH

logic                            clk;
logic                            rst_n;
logic                            req_valid;
logic                            req_ready;
axl_req_t                        req;
logic                            rsp_valid;
logic                            rsp_ready;
axl_rsp_t                        rsp;
logic                            refill_valid;
logic                            refill_ready;
axl_refill_req_t                 refill;
logic                            fill_beat_valid;
axl_fill_beat_t                  fill_beat;
logic                            wb_valid;
logic                            wb_ready;
axl_wb_req_t                     wb;
logic                            wb_ack_valid;
axl_wb_ack_t                     wb_ack;
// A body checks only the fields of the prefetch events and error records it models.
/* verilator lint_off UNUSEDSIGNAL */
logic                            pf_evt_valid;
axl_pf_event_t                   pf_evt;
axl_err_rec_t                    err;
logic                            inj_done;
/* verilator lint_on UNUSEDSIGNAL */
logic            [   MshrIdxW:0] mshr_free;
logic                            wr_obs_valid;
logic            [LineAddrW-1:0] wr_obs_line;
logic                            err_valid;
axl_inj_t                        inj;  // error injection command (valid: a one-cycle strobe)
axl_csr_t                        csr;
logic                            idle;

// Writes ordered by the bank: observation point (the bank has no write observation output).
assign wr_obs_valid = u_dut.obs_wr_valid;
assign wr_obs_line  = u_dut.obs_wr_line;

axl_bank #(
    .Cfg    (Cfg),
    .BankIdx(BankIdx)
) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .test_mode_i      (1'b0),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .rsp_valid_o      (rsp_valid),
    .rsp_ready_i      (rsp_ready),
    .rsp_o            (rsp),
    .refill_valid_o   (refill_valid),
    .refill_ready_i   (refill_ready),
    .refill_o         (refill),
    .fill_beat_valid_i(fill_beat_valid),
    .fill_beat_i      (fill_beat),
    .wb_valid_o       (wb_valid),
    .wb_ready_i       (wb_ready),
    .wb_o             (wb),
    .wb_ack_valid_i   (wb_ack_valid),
    .wb_ack_i         (wb_ack),
    .pf_evt_valid_o   (pf_evt_valid),
    .pf_evt_o         (pf_evt),
    .mshr_free_o      (mshr_free),
    .pmu_evt_o        (),
    .err_valid_o      (err_valid),
    .err_o            (err),
    .inj_i            (inj),
    .inj_done_o       (inj_done),
    .csr_i            (csr),
    .mnt_range_i      ('0),
    .idle_o           (idle)
);

initial begin
  clk = 1'b0;
  forever #(HalfPeriod) clk = ~clk;
end

function automatic int unsigned key_of(axl_src_e src, logic [ReqTagW-1:0] tag);
  return 32'(src) * (2 ** ReqTagW) + 32'(tag);
endfunction

// The byte offset is not part of the line address.
/* verilator lint_off UNUSEDSIGNAL */
function automatic logic [LineAddrW-1:0] line_of(logic [AddrW-1:0] addr);
  return addr[AddrW-1:OffW];
endfunction
/* verilator lint_on UNUSEDSIGNAL */

`endif  // TB_AXL_BANK_DUT_SVH
