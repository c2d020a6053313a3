// Bank unit test in the Gateway configuration, bank 2
// (16 ways, 256 sets, 16 MSHRs, 8 write-back entries).
// The body, stimulus and checks are in tb_axl_bank_body.sv; +seed=N picks the random sequence,
// +reqs=N the number of random requests, +no_errors turns off memory error injection,
// +trace_line=<hex> prints the refills and answers of one line.
`include "dv/unit/bank/tb_axl_bank_body.sv"

module tb_axl_bank_gw;

  tb_axl_bank_body #(
      .Cfg    (axl_pkg::CfgGateway),
      .BankIdx(2),
      .CfgName("gateway")
  ) u_body ();

endmodule
