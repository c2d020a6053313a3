// List prefetcher unit test in the Smoke configuration.
// The body, stimulus and checks are in tb_axl_lpf_body.sv; +seed=N picks the hash masks, the
// scratchpad window, the lines and the latencies; +lpf_case=NAME runs one case of run_all.
`include "dv/unit/lpf/tb_axl_lpf_body.sv"

module tb_axl_lpf_smoke;

  tb_axl_lpf_body #(
      .Cfg    (axl_pkg::CfgSmoke),
      .CfgName("smoke")
  ) u_body ();

endmodule
