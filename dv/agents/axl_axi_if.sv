// AXI4 interface of a subordinate port of the cache, with the AMBA 5 AWATOP field, for the
// requester driver, the monitor and the protocol checkers.
//
// Signals are named after the AMBA channels (aw_*, w_*, b_*, ar_*, r_*). The testbench always
// instantiates DataW = 128 and connects the low PortDataW or MemDataW bits to the design; the
// classes are told the real bus width in bytes and leave the upper lanes at zero.
// Clocking blocks: req_cb for the requester driver (drives AW, W, AR, B ready, R ready), mon_cb
// samples everything. The subordinate side is the design, connected by continuous assignments
// (a clocking-block output may not be driven that way, so the DRAM side has its own interface,
// axl_axi_dram_if). Inputs are sampled in the step before the rising edge (#1step); outputs are
// driven just after it, so a value driven at edge N is seen by the design at edge N+1.
interface axl_axi_if #(
    parameter int DataW = 128
) (
    input logic clk,   // interface clock
    input logic rst_n  // active-low reset
);

  localparam int StrbW = DataW / 8;

  // Write address channel
  logic             aw_valid;
  logic             aw_ready;
  logic [      5:0] aw_id;
  logic [     39:0] aw_addr;
  logic [      7:0] aw_len;
  logic [      2:0] aw_size;
  logic [      1:0] aw_burst;
  logic             aw_lock;
  logic [      3:0] aw_cache;
  logic [      2:0] aw_prot;
  logic [      3:0] aw_qos;
  logic [      4:0] aw_user;
  logic [      5:0] aw_atop;
  // Write data channel
  logic             w_valid;
  logic             w_ready;
  logic [DataW-1:0] w_data;
  logic [StrbW-1:0] w_strb;
  logic             w_last;
  // Write response channel
  logic             b_valid;
  logic             b_ready;
  logic [      5:0] b_id;
  logic [      1:0] b_resp;
  // Read address channel
  logic             ar_valid;
  logic             ar_ready;
  logic [      5:0] ar_id;
  logic [     39:0] ar_addr;
  logic [      7:0] ar_len;
  logic [      2:0] ar_size;
  logic [      1:0] ar_burst;
  logic             ar_lock;
  logic [      3:0] ar_cache;
  logic [      2:0] ar_prot;
  logic [      3:0] ar_qos;
  logic [      4:0] ar_user;
  // Read data channel
  logic             r_valid;
  logic             r_ready;
  logic [      5:0] r_id;
  logic [DataW-1:0] r_data;
  logic [      1:0] r_resp;
  logic             r_last;

  // Not every class uses every clocking-block signal in every bench.
  // The testbench top sets the requester's valid and ready signals idle at time zero, before the
  // first clocking-block drive, so that they are low during reset from the start.
  /* verilator lint_off MULTIDRIVENPROC */
  /* verilator lint_off UNUSEDSIGNAL */
  clocking req_cb @(posedge clk);
    default input #1step output #0;
    output aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot;
    output aw_qos, aw_user, aw_atop;
    output w_valid, w_data, w_strb, w_last;
    output b_ready;
    output ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot;
    output ar_qos, ar_user;
    output r_ready;
    input aw_ready, w_ready, b_valid, b_id, b_resp, ar_ready;
    input r_valid, r_id, r_data, r_resp, r_last;
    input rst_n;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input aw_valid, aw_ready, aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache;
    input aw_prot, aw_qos, aw_user, aw_atop;
    input w_valid, w_ready, w_data, w_strb, w_last;
    input b_valid, b_ready, b_id, b_resp;
    input ar_valid, ar_ready, ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache;
    input ar_prot, ar_qos, ar_user;
    input r_valid, r_ready, r_id, r_data, r_resp, r_last;
    input rst_n;
  endclocking
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on MULTIDRIVENPROC */

endinterface
