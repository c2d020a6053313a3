// Bank unit test in the smoke configuration, bank 1
// (8 ways, 64 sets, 8 MSHRs, 4 write-back entries).
// The body, stimulus and checks are in tb_axl_bank_body.sv; +seed=N picks the random sequence,
// +reqs=N the number of random requests, +no_errors turns off memory error injection,
// +trace_line=<hex> prints the refills and answers of one line.
`include "dv/unit/bank/tb_axl_bank_body.sv"

module tb_axl_bank_smoke;

  tb_axl_bank_body #(
      .Cfg    (axl_pkg::CfgSmoke),
      .BankIdx(1),
      .CfgName("smoke")
  ) u_body ();

endmodule
