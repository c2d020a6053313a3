// AXI4 interface of a manager port of the cache, for the DRAM model (an AXI4 subordinate).
//
// Signals are named after the AMBA channels (aw_*, w_*, b_*, ar_*, r_*) as in axl_axi_if. The
// testbench instantiates DataW = 128 and connects the low MemDataW bits to the design. The
// requester side is the design, connected by continuous assignments; the clocking block sub_cb
// drives the ready signals of AW, W and AR and the B and R channels and samples the rest.
// Inputs are sampled in the step before the rising edge (#1step); outputs are driven just after
// it, so a value driven at edge N is seen by the design at edge N+1.
interface axl_axi_dram_if #(
    parameter int DataW = 128
) (
    input logic clk,   // interface clock
    input logic rst_n  // active-low reset
);

  localparam int StrbW = DataW / 8;

  // Write address channel
  logic                aw_valid;
  logic                aw_ready;
  logic [         5:0] aw_id;
  logic [        39:0] aw_addr;
  logic [         7:0] aw_len;
  logic [         2:0] aw_size;
  logic [         1:0] aw_burst;
  logic                aw_lock;
  logic [         3:0] aw_cache;
  logic [         2:0] aw_prot;
  logic [         3:0] aw_qos;
  logic [         4:0] aw_user;
  logic [         5:0] aw_atop;
  // Write data channel
  logic                w_valid;
  logic                w_ready;
  logic [   DataW-1:0] w_data;
  logic [   StrbW-1:0] w_strb;
  logic                w_last;
  logic [DataW/64-1:0] w_user;  // poison, one bit per 64 data bits
  // Write response channel
  logic                b_valid;
  logic                b_ready;
  logic [         5:0] b_id;
  logic [         1:0] b_resp;
  // Read address channel
  logic                ar_valid;
  logic                ar_ready;
  logic [         5:0] ar_id;
  logic [        39:0] ar_addr;
  logic [         7:0] ar_len;
  logic [         2:0] ar_size;
  logic [         1:0] ar_burst;
  logic                ar_lock;
  logic [         3:0] ar_cache;
  logic [         2:0] ar_prot;
  logic [         3:0] ar_qos;
  logic [         4:0] ar_user;
  // Read data channel
  logic                r_valid;
  logic                r_ready;
  logic [         5:0] r_id;
  logic [   DataW-1:0] r_data;
  logic [         1:0] r_resp;
  logic                r_last;
  logic [DataW/64-1:0] r_user;  // poison, one bit per 64 data bits

  // Not every class uses every clocking-block signal in every bench.
  // The testbench top sets the DRAM model's valid and ready signals idle at time zero, before the
  // first clocking-block drive, so that they are low during reset from the start.
  /* verilator lint_off MULTIDRIVENPROC */
  /* verilator lint_off UNUSEDSIGNAL */
  clocking sub_cb @(posedge clk);
    default input #1step output #0;
    output aw_ready, w_ready, ar_ready;
    output b_valid, b_id, b_resp;
    output r_valid, r_id, r_data, r_resp, r_last, r_user;
    input aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot;
    input aw_qos, aw_user, aw_atop;
    input w_valid, w_data, w_strb, w_last, w_user;
    input b_ready;
    input ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot;
    input ar_qos, ar_user;
    input r_ready;
    input rst_n;
  endclocking
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on MULTIDRIVENPROC */

endinterface
