// Unit test of axl_cg_reg against the common-cell contract: Width flops without reset that load
// d_i at a rising edge of clk_i in a cycle with en_i high and hold otherwise; q_o shows the
// loaded value from the loading edge. A group of at least MinGateW bits is built with a clock
// gate, a narrower one with enable flops; both must behave the same.
//
// Four instances: 77 bits and 8 bits (MinGateW 8) take the gated form, 3 bits and 1 bit the
// enable form. Each has its own random en_i and d_i, changed at random points of both clock
// phases (3 or 7 steps into a half period, as the clock-gate test drives its enable), so that
// an enable or data change while the clock is high must not reach q_o before the next rising
// edge. The model takes en_i and d_i as they stand at the rising edge. q_o is compared with the
// model at every time step away from the clock and input edges, once the instance has loaded
// a first value (there is no reset, so q_o is unknown before). Loads and holds are counted per
// instance; the test fails if either is rare.
module tb_axl_cg_reg;

  localparam int unsigned NumDut = 4;
  localparam int unsigned WidthTab[NumDut] = '{77, 8, 3, 1};
  localparam int unsigned MinGateTab[NumDut] = '{4, 8, 4, 4};
  localparam int unsigned Cycles = 10000;
  localparam time HalfPeriod = 10;

  logic clk = 1'b0;
  int unsigned errors;
  int unsigned loads[NumDut];
  int unsigned holds[NumDut];
  int unsigned checks[NumDut];
  bit running;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // The clock starts low from its declaration, so that no clock edge happens at time zero
  // (a driven start value would make an edge whenever the random initial value was 1, which
  // the clock gates' assertions sample before any flop has settled).
  initial begin
    forever #(HalfPeriod) clk = ~clk;
  end

  for (genvar g = 0; g < NumDut; g++) begin : gen_dut
    localparam int unsigned Width = WidthTab[g];

    logic en;
    logic [Width-1:0] d;
    logic [Width-1:0] q;
    logic [Width-1:0] model;
    bit loaded;  // the model holds a value (the instance has loaded at least once)

    axl_cg_reg #(
        .Width   (Width),
        .MinGateW(MinGateTab[g])
    ) u_dut (
        .clk_i      (clk),
        .test_mode_i(1'b0),
        .en_i       (en),
        .d_i        (d),
        .q_o        (q)
    );

    // Model: the inputs as they stand at the rising edge (they never change at that step).
    initial begin
      loaded = 1'b0;
      model  = '0;
      forever begin
        @(posedge clk);
        if (en) begin
          model  = d;
          loaded = 1'b1;
          if (running) loads[g]++;
        end else if (loaded && running) begin
          holds[g]++;
        end
      end
    end

    // Inputs: one change point per half period, 3 or 7 steps in; the enable and the data
    // change independently, in either phase of the clock.
    initial begin
      en = 1'b0;
      d  = '0;
      forever begin
        repeat (($urandom_range(1) != 0) ? 3 : 7) #1;
        if ($urandom_range(2) == 0) en = 1'($urandom());
        if ($urandom_range(1) == 0) d = Width'({$urandom(), $urandom(), $urandom()});
        while ($time % HalfPeriod != 0) #1;
      end
    end

    // Compare at every step except those of a clock edge (phase 0) or an input change (3, 7).
    initial begin
      #(2 * HalfPeriod);
      forever begin
        automatic int unsigned phase;
        #1;
        phase = 32'($time % HalfPeriod);
        if (phase == 0 || phase == 3 || phase == 7 || !loaded) continue;
        checks[g]++;
        if (q !== model) begin
          fail($sformatf(
               "cg_reg %0d (width %0d): q_o %h, model %h (clk %b, en %b)",
               g,
               Width,
               q,
               model,
               clk,
               en
               ));
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    running = 1'b0;
    for (int i = 0; i < NumDut; i++) begin
      loads[i]  = 0;
      holds[i]  = 0;
      checks[i] = 0;
    end
    // The counts start after the first cycles so that every input process has driven.
    repeat (2) @(negedge clk);
    running = 1'b1;
    repeat (Cycles) @(negedge clk);
    running = 1'b0;
    @(negedge clk);
    for (int i = 0; i < NumDut; i++) begin
      $display("cg_reg %0d (width %0d, MinGateW %0d): %0d loads, %0d holds, %0d samples", i,
               WidthTab[i], MinGateTab[i], loads[i], holds[i], checks[i]);
      if (loads[i] < Cycles / 5 || holds[i] < Cycles / 5) begin
        fail($sformatf("cg_reg %0d: too few loads or holds", i));
      end
      if (checks[i] < Cycles * 10) fail($sformatf("cg_reg %0d: too few samples", i));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(Cycles + 100) * 4 * HalfPeriod);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
