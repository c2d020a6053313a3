// Unit test of axl_rst_sync in the block's scan test mode (integration guide, "Test and DFT",
// and common cells document, axl_rst_sync): with test_mode_i = 1 the synchronizer is bypassed,
// rst_no = rst_ni at once (combinational, no clock needed), in both directions; with
// test_mode_i = 0 rst_no falls with rst_ni and rises on the Stages-th rising edge of clk_i after
// rst_ni rises.
//
// Two instances (the default 2 stages and Stages = 3). Phases: test mode off (functional check
// as the cell's own unit test), test mode on with the clock running, test mode on with the clock
// stopped, test mode off again. rst_ni toggles at random points away from the clock edges,
// including pulses shorter than a period; in test mode rst_no must equal rst_ni one time step
// after every change and at every step, in functional mode the synchronized model. test_mode_i
// changes only while rst_ni is low (the guide: test mode changes while the resets are
// asserted). The cells are connected by implicit named connections (.*) to signals named as
// their ports, so that this bench also builds on an RTL whose synchronizer lacks test_mode_i
// (there the test-mode checks fail at run time); the output is named explicitly.
module tb_axl_test_mode_rst;

  localparam int unsigned NumDut = 2;
  localparam int unsigned Resets = 300;  // rst_ni pulses per phase
  localparam time HalfPeriod = 5;
  localparam int unsigned StagesTab[NumDut] = '{2, 3};

  logic clk_i;
  logic rst_ni;
  logic test_mode_i;
  logic [NumDut-1:0] rst_out;
  bit clk_run;  // the clock toggles
  int unsigned errors;
  int unsigned checks;
  int unsigned test_checks;  // samples taken in test mode
  int unsigned edges_since_release;  // rising edges seen with rst_ni high

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  axl_rst_sync u_dut_default (
      .rst_no(rst_out[0]),
      .*
  );

  axl_rst_sync #(
      .Stages(3)
  ) u_dut_three (
      .rst_no(rst_out[1]),
      .*
  );

  initial begin
    clk_i = 1'b0;
    forever begin
      #(HalfPeriod);
      if (clk_run) clk_i = ~clk_i;
    end
  end

  initial begin
    edges_since_release = 0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) edges_since_release = 0;
      else if (edges_since_release < 100) edges_since_release++;
    end
  end

  // Every time step the outputs equal the model, except in the steps where the clock (phase 0)
  // or rst_ni (phase 2) changes.
  initial begin
    #3;
    forever begin
      #1;
      if ($time % HalfPeriod == 0 || $time % HalfPeriod == 2) continue;
      if (test_mode_i) test_checks++;
      for (int i = 0; i < NumDut; i++) begin
        automatic
        logic
        exp = test_mode_i ? rst_ni : rst_ni && (edges_since_release >= StagesTab[i]);
        checks++;
        if (rst_out[i] !== exp) begin
          fail($sformatf(
               "rst_sync %0d: rst_no %b, expected %b (test mode %b, rst_ni %b, %0d edges)",
               i,
               rst_out[i],
               exp,
               test_mode_i,
               rst_ni,
               edges_since_release
               ));
        end
      end
    end
  end

  // rst_ni pulses of random length, changed only in phase 2 of the half period.
  task automatic pulses(int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      rst_ni = 1'b1;
      repeat ($urandom_range(80, 1)) #1;
      while ($time % HalfPeriod != 2) #1;
      rst_ni = 1'b0;
      repeat ($urandom_range(25, 1)) #1;
      while ($time % HalfPeriod != 2) #1;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    test_checks = 0;
    clk_run = 1'b1;
    test_mode_i = 1'b0;
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_ni = 1'b1;
    #2 rst_ni = 1'b0;
    #20;
    pulses(Resets);
    // Test mode on while the reset is asserted (rst_ni ends each pulse low, in phase 2).
    test_mode_i = 1'b1;
    pulses(Resets);
    // Test mode with the clock stopped: the bypass needs no clock.
    clk_run = 1'b0;
    pulses(Resets);
    clk_run = 1'b1;
    #(4 * HalfPeriod);
    while ($time % HalfPeriod != 2) #1;
    rst_ni = 1'b0;
    #(2 * HalfPeriod);
    test_mode_i = 1'b0;
    pulses(Resets);
    rst_ni = 1'b1;
    #100;
    $display("test mode rst_sync: %0d samples checked, %0d in test mode", checks, test_checks);
    if (checks < 4 * Resets * 20 || test_checks < 2 * Resets * 10) begin
      fail("test mode rst_sync: too few checks");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(4 * Resets) * 200);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
