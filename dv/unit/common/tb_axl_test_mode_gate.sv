// Unit test of the clock-gate cells in the block's scan test mode (integration guide, "Test and
// DFT", and common cells document, "Test mode"): with test_mode_i = 1 every clock gate passes
// every clock edge, so
// - axl_clk_gate with test_en_i high: clk_o follows clk_i in every cycle, whatever en_i, from
//   the first low phase of clk_i with test_en_i high;
// - axl_cg_reg of at least MinGateW bits (the gated form): q_o takes d_i at every rising edge of
//   clk_i, whatever en_i;
// - axl_cg_reg narrower than MinGateW (the enable form): unchanged, q_o takes d_i only at an edge
//   with en_i high.
// With test_mode_i = 0 the same cells load only in enabled cycles. The test runs a phase with
// test mode off, one with it on (set while the clock is low and held, as the static test input
// is) and one off again; en_i and d_i change at random away from the clock edges, en_i mostly
// low so that test mode shows. clk_o is compared with clk_i at every time step away from the
// edges, each register after every rising edge with a model of the cell's rule.
// The cells are connected by implicit named connections (.*) to signals named as their ports,
// so that this bench also builds on an RTL whose cells lack test_mode_i (there the test-mode
// checks fail at run time); the other ports are named explicitly.
module tb_axl_test_mode_gate;

  localparam int unsigned Cycles = 3000;  // clock cycles per phase
  localparam time HalfPeriod = 10;
  localparam int unsigned WideW = 8;  // gated form of axl_cg_reg (at least MinGateW = 4)
  localparam int unsigned NarrowW = 2;  // enable form

  logic clk_i;
  logic test_mode_i;  // the block's test mode, to every cell that has the port
  logic en;
  logic [WideW-1:0] d;
  logic clk_gated;
  logic [WideW-1:0] q_wide;
  logic [NarrowW-1:0] q_narrow;
  logic [WideW-1:0] exp_wide;  // model of each register after the last rising edge
  logic [NarrowW-1:0] exp_narrow;
  logic on_at_rise;  // model of the gate: enable (en or test mode) latched before the edge
  bit model_valid;  // the registers' models hold a loaded value
  int unsigned errors;
  int unsigned checks;
  int unsigned test_loads;  // edges in test mode without en at which the wide register loaded

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  axl_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (en),
      .test_en_i(test_mode_i),
      .clk_o    (clk_gated)
  );

  axl_cg_reg #(
      .Width(WideW)
  ) u_reg_wide (
      .en_i(en),
      .d_i (d),
      .q_o (q_wide),
      .*
  );

  axl_cg_reg #(
      .Width(NarrowW)
  ) u_reg_narrow (
      .en_i(en),
      .d_i (d[NarrowW-1:0]),
      .q_o (q_narrow),
      .*
  );

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  // Models, updated at the rising edge from the inputs as they stood just before it.
  initial begin
    on_at_rise  = 1'b0;
    model_valid = 1'b0;
    forever begin
      @(posedge clk_i);
      on_at_rise = en || test_mode_i;
      if (en || test_mode_i) exp_wide = d;
      if (en) exp_narrow = d[NarrowW-1:0];
      // Both registers have held a known value since the first enabled edge.
      if (en) model_valid = 1'b1;
    end
  end

  // The gate's output against the model at every time step except those in which the clock
  // (phase 0) or an input (phases 3 and 7 of the half period) changes.
  initial begin
    #(2 * HalfPeriod);
    forever begin
      automatic int unsigned phase;
      #1;
      phase = 32'($time % HalfPeriod);
      if (phase == 0 || phase == 3 || phase == 7) continue;
      checks++;
      if (clk_gated !== (clk_i && on_at_rise)) begin
        fail($sformatf(
             "clk_gate: clk_o %b with clk_i %b, en %b, test mode %b at the edge",
             clk_gated,
             clk_i,
             en,
             test_mode_i
             ));
      end
      if (test_mode_i && clk_i && clk_gated !== 1'b1) begin
        fail("clk_gate: clk_o low in a high phase of clk_i in test mode");
      end
    end
  end

  // The registers one step after each rising edge.
  initial begin
    forever begin
      @(posedge clk_i);
      #1;
      if (!model_valid) continue;
      checks++;
      if (q_wide !== exp_wide) begin
        fail($sformatf(
             "cg_reg %0d bits (gated form): q_o %h, expected %h (test mode %b, en %b)",
             WideW,
             q_wide,
             exp_wide,
             test_mode_i,
             en
             ));
      end else if (test_mode_i && !en) begin
        test_loads++;
      end
      if (q_narrow !== exp_narrow) begin
        fail($sformatf(
             "cg_reg %0d bits (enable form): q_o %h, expected %h (test mode %b)",
             NarrowW,
             q_narrow,
             exp_narrow,
             test_mode_i
             ));
      end
    end
  end

  // One phase of `n` cycles: inputs change 3 or 7 steps into either half period.
  task automatic run_phase(int unsigned n);
    for (int unsigned c = 0; c < 2 * n; c++) begin
      repeat (($urandom_range(1) != 0) ? 3 : 7) #1;
      if ($urandom_range(3) == 0) en = ($urandom_range(4) == 0);
      d = WideW'($urandom());
      while ($time % HalfPeriod != 0) #1;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    test_loads = 0;
    test_mode_i = 1'b0;
    en = 1'b0;
    d = '0;
    run_phase(Cycles);
    // Test mode is set while the clock is low, a step after the falling edge, and held.
    @(negedge clk_i);
    #1 test_mode_i = 1'b1;
    run_phase(Cycles);
    @(negedge clk_i);
    #1 test_mode_i = 1'b0;
    run_phase(Cycles);
    #(4 * HalfPeriod);
    $display("test mode gate: %0d checks, %0d loads in test mode without en", checks, test_loads);
    // en is high in about a fifth of the cycles: most test-mode edges must have loaded.
    if (test_loads < Cycles / 2) begin
      fail($sformatf("cg_reg: %0d loads without en in %0d test-mode cycles", test_loads, Cycles));
    end
    if (checks < Cycles * 30) fail("test mode gate: too few checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(3 * Cycles + 100) * 4 * HalfPeriod);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
