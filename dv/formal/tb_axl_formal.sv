// Random simulation of the formal properties of dv/formal/ as concurrent assertions.
//
// One random bench per proved parameterization of the FIFO, spill register and round-robin
// arbiter wrappers, and of the QoS-scaled weighted arbiter's (the same parameters as the .sby
// tasks), plus FIFOs of depth 7 and QoS-scaled weighted arbiters of four requesters with 2-bit
// weights and of six at the crossbar's widths, beyond what the proofs cover. Each bench drives its
// wrapper at random; the wrappers' concurrent assertions and the cells' own do the checking (an
// assertion failure is an %Error line, which fails the run). The clock runs for
// Cycles cycles with an asynchronous reset at the start and NumResets more at random cycles in
// the middle of traffic. At the end every bench must have exercised its checks at least
// MinChecks times and reached its corner case at least once, or the test fails.
// Seed: +seed=N (through +verilator+seed+N, as dv/scripts/run_test.sh passes it).
module tb_axl_formal;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned NumResets = 4;
  localparam int unsigned MinChecks = 500;
  localparam int unsigned NumBench = 16;
  localparam time HalfPeriod = 5;

  logic clk;
  // The asynchronous reset of the cells also feeds the assertions' "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int unsigned checks[NumBench];
  int unsigned corners[NumBench];
  string names[NumBench];

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Benches
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FifoN = 8;
  localparam int unsigned FifoDepth[FifoN] = '{1, 1, 3, 3, 4, 4, 7, 7};
  localparam bit FifoFt[FifoN] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
  for (genvar g = 0; g < FifoN; g++) begin : gen_fifo
    tb_axl_fifo_prop #(
        .Depth      (FifoDepth[g]),
        .FallThrough(FifoFt[g])
    ) u_bench (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .checks_o (checks[g]),
        .corners_o(corners[g])
    );
    initial names[g] = $sformatf("fifo depth %0d fall-through %0d", FifoDepth[g], FifoFt[g]);
  end

  localparam int unsigned SpillBase = FifoN;
  localparam int unsigned SpillN = 2;
  localparam int unsigned SpillWidth[SpillN] = '{1, 8};
  for (genvar g = 0; g < SpillN; g++) begin : gen_spill
    tb_axl_spill_reg_prop #(
        .Width(SpillWidth[g])
    ) u_bench (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .checks_o (checks[SpillBase+g]),
        .corners_o(corners[SpillBase+g])
    );
    initial names[SpillBase+g] = $sformatf("spill register width %0d", SpillWidth[g]);
  end

  localparam int unsigned RrBase = SpillBase + SpillN;
  localparam int unsigned RrN = 3;
  localparam int unsigned RrReq[RrN] = '{2, 5, 8};
  for (genvar g = 0; g < RrN; g++) begin : gen_rr
    tb_axl_rr_arb_prop #(
        .N(RrReq[g])
    ) u_bench (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .checks_o (checks[RrBase+g]),
        .corners_o(corners[RrBase+g])
    );
    initial names[RrBase+g] = $sformatf("round-robin arbiter N %0d", RrReq[g]);
  end

  localparam int unsigned QosWrrBase = RrBase + RrN;
  localparam int unsigned QosWrrN = 3;
  localparam int unsigned QosWrrReq[QosWrrN] = '{3, 4, 6};
  localparam int unsigned QosWrrWeightW[QosWrrN] = '{1, 2, 4};
  localparam int unsigned QosWrrQosW[QosWrrN] = '{2, 2, 4};
  localparam int unsigned QosWrrClassW[QosWrrN] = '{1, 1, 2};
  for (genvar g = 0; g < QosWrrN; g++) begin : gen_qos_wrr
    tb_axl_qos_wrr_arb_prop #(
        .N      (QosWrrReq[g]),
        .WeightW(QosWrrWeightW[g]),
        .QosW   (QosWrrQosW[g]),
        .ClassW (QosWrrClassW[g])
    ) u_bench (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .checks_o (checks[QosWrrBase+g]),
        .corners_o(corners[QosWrrBase+g])
    );
    initial begin
      names[QosWrrBase+g] = $sformatf(
          "QoS weighted arbiter N %0d WeightW %0d QosW %0d ClassW %0d",
          QosWrrReq[g],
          QosWrrWeightW[g],
          QosWrrQosW[g],
          QosWrrClassW[g]
      );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Resets and verdict
  // ---------------------------------------------------------------------------------------------
  initial begin
    int unsigned reset_at[NumResets];
    int unsigned errors;
    rst_n = 1'b0;
    foreach (reset_at[i]) reset_at[i] = $urandom_range(Cycles - 1000, 1000);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(negedge clk);
      foreach (reset_at[i]) begin
        if (c == reset_at[i]) begin
          rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          rst_n = 1'b1;
        end
      end
    end
    errors = 0;
    for (int unsigned b = 0; b < NumBench; b++) begin
      $display("%-52s checks %0d corner cases %0d", names[b], checks[b], corners[b]);
      if (checks[b] < MinChecks || corners[b] == 0) begin
        $error("%s: too few checks exercised", names[b]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
