// Unit test of axl_rst_sync against the common-cell contract.
//
// Two instances: the default number of stages (2) and Stages = 3. Reset is asserted at random
// points inside the clock period, including pulses shorter than one period; rst_no must fall
// within one time step of rst_ni (asynchronous assertion), stay low while rst_ni is low, and
// rise right after the Stages-th rising edge that follows the release (synchronous
// deassertion), never in between. The output is sampled at every time step.
module tb_axl_rst_sync;

  localparam int unsigned NumDut = 2;
  localparam int unsigned Resets = 400;
  localparam time HalfPeriod = 5;

  logic clk;
  logic rst_n;
  logic [NumDut-1:0] rst_out;
  int unsigned errors;
  int unsigned checks;
  int unsigned edges_since_release;  // rising edges seen with rst_ni high
  localparam int unsigned StagesTab[NumDut] = '{2, 3};

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  axl_rst_sync u_dut_default (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(1'b0),
      .rst_no     (rst_out[0])
  );

  axl_rst_sync #(
      .Stages(3)
  ) u_dut_three (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(1'b0),
      .rst_no     (rst_out[1])
  );

  initial begin
    edges_since_release = 0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) edges_since_release = 0;
      else if (edges_since_release < 100) edges_since_release++;
    end
  end

  // Every time step the output equals the model, except in the steps where the clock (phase 0)
  // or rst_ni (phase 2) changes.
  initial begin
    #3;
    forever begin
      #1;
      if ($time % HalfPeriod == 0 || $time % HalfPeriod == 2) continue;
      for (int i = 0; i < NumDut; i++) begin
        automatic logic exp = rst_n && (edges_since_release >= StagesTab[i]);
        checks++;
        if (rst_out[i] !== exp) begin
          fail($sformatf(
               "rst_sync %0d: rst_no %b, expected %b (rst_ni %b, %0d edges)",
               i,
               rst_out[i],
               exp,
               rst_n,
               edges_since_release
               ));
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_n  = 1'b1;
    #2 rst_n = 1'b0;
    #20;
    for (int unsigned k = 0; k < Resets; k++) begin
      // rst_ni changes only in phase 2 of the half period, away from the clock edges.
      rst_n = 1'b1;
      repeat ($urandom_range(80, 1)) #1;
      while ($time % HalfPeriod != 2) #1;
      rst_n = 1'b0;
      repeat ($urandom_range(25, 1)) #1;
      while ($time % HalfPeriod != 2) #1;
    end
    rst_n = 1'b1;
    #100;
    $display("rst_sync: %0d samples checked over %0d resets", checks, Resets);
    if (checks < Resets * 20) fail("rst_sync: too few checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(Resets) * 200);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
