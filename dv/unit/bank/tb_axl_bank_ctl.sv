// Bank unit test in the Controller configuration, bank 0
// (4 ways, 64 sets, 4 MSHRs, 2 write-back entries).
// The body, stimulus and checks are in tb_axl_bank_body.sv; +seed=N picks the random sequence,
// +reqs=N the number of random requests, +no_errors turns off memory error injection,
// +trace_line=<hex> prints the refills and answers of one line.
`include "dv/unit/bank/tb_axl_bank_body.sv"

module tb_axl_bank_ctl;

  tb_axl_bank_body #(
      .Cfg    (axl_pkg::CfgController),
      .BankIdx(0),
      .CfgName("controller")
  ) u_body ();

endmodule
