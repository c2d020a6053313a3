// Unit test of axl_fifo against the common-cell contract.
//
// Six instances cover depths 1, 2, 3, 4 and 7 with and without FallThrough. Each one is driven
// with random valid/ready in phases of different rates and checked, every cycle, against a
// queue model: data order, count_o, out_valid_o, in_ready_o (low only when full; with
// FallThrough a full FIFO takes a push in the cycle it is popped), the one-cycle latency of a
// registered FIFO, the same-cycle pass-through of an empty fall-through FIFO, flush_i, and an
// asynchronous reset in the middle of traffic. A probe toggles out_ready_i inside the cycle to
// show that out_valid_o does not depend on it. Inputs change on the falling clock edge and
// outputs are sampled before the rising one, so no check races the flops.
module tb_axl_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned NumDut = 6;
  localparam int unsigned DepthTab[NumDut] = '{1, 1, 2, 3, 4, 7};
  localparam bit FallThroughTab[NumDut] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned MinPops = 5000;  // per instance
  localparam int unsigned NumResets = 6;
  localparam time HalfPeriod = 5;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned in_pct;  // probability in percent that the source offers an item
  int unsigned out_pct;  // probability in percent that the sink is ready
  int unsigned errors;
  int unsigned pops[NumDut];
  int unsigned pass_through[NumDut];
  int unsigned full_pops[NumDut];
  int unsigned flushes[NumDut];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  for (genvar g = 0; g < NumDut; g++) begin : gen_dut
    localparam int unsigned Depth = DepthTab[g];
    localparam bit FallThrough = FallThroughTab[g];
    localparam int unsigned CntW = $clog2(Depth + 1);

    logic             flush;
    logic             in_valid;
    logic             in_ready;
    logic [Width-1:0] in_data;
    logic             out_valid;
    logic             out_ready;
    logic [Width-1:0] out_data;
    logic [ CntW-1:0] count;

    axl_fifo #(
        .Width      (Width),
        .Depth      (Depth),
        .FallThrough(FallThrough)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .test_mode_i(1'b0),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    logic [Width-1:0] model[$];
    bit holding;  // the source offered an item that was not yet accepted

    // Asynchronous reset: outputs clear before the next clock edge.
    always @(negedge rst_n) begin
      #1;
      if (count !== '0) fail($sformatf("fifo %0d: count %0d right after reset", g, count));
      if (!FallThrough && out_valid !== 1'b0) fail($sformatf("fifo %0d: out_valid in reset", g));
    end

    initial begin
      flush = 1'b0;
      in_valid = 1'b0;
      in_data = '0;
      out_ready = 1'b0;
      holding = 1'b0;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          model.delete();
          holding = 1'b0;
          flush = 1'b0;
          in_valid = 1'b0;
          out_ready = 1'b0;
          continue;
        end
        // Source: a valid that was not accepted stays with its payload.
        if (!holding) begin
          in_valid = ($urandom_range(99) < in_pct);
          in_data  = Width'($urandom());
        end
        flush = !in_valid && ($urandom_range(999) < 3);
        // out_valid_o must not change when out_ready_i does.
        out_ready = 1'b0;
        #1;
        begin
          automatic logic valid_unready = out_valid;
          out_ready = ($urandom_range(99) < out_pct);
          #1;
          if (out_valid !== valid_unready) begin
            fail($sformatf("fifo %0d: out_valid depends on out_ready", g));
          end
        end
        check_cycle();
      end
    end

    task automatic check_cycle();
      automatic int unsigned held = model.size();
      automatic bit exp_valid = (held > 0) || (FallThrough && in_valid);
      automatic bit exp_ready = (held < Depth) || (FallThrough && out_ready);
      automatic bit push;
      automatic bit pop;
      if (count !== CntW'(held)) fail($sformatf("fifo %0d: count %0d, model %0d", g, count, held));
      if (out_valid !== exp_valid) begin
        fail($sformatf("fifo %0d: out_valid %b, model holds %0d", g, out_valid, held));
      end
      if (in_ready !== exp_ready) begin
        fail($sformatf(
             "fifo %0d: in_ready %b with %0d of %0d held, out_ready %b",
             g,
             in_ready,
             held,
             Depth,
             out_ready
             ));
      end
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;
      if (pop) begin
        automatic logic [Width-1:0] exp = (held > 0) ? model[0] : in_data;
        if (out_data !== exp) begin
          fail($sformatf("fifo %0d: popped %h, expected %h", g, out_data, exp));
        end
        if (held == 0) pass_through[g]++;
        if (held == Depth) full_pops[g]++;
        pops[g]++;
      end
      if (pop && held > 0) void'(model.pop_front());
      if (push && !(pop && held == 0)) model.push_back(in_data);
      if (flush) begin
        model.delete();
        flushes[g]++;
      end
      holding = in_valid && !in_ready;
    endtask
  end

  // Rate phases: fill, drain, balanced, saturated, stalled.
  task automatic pick_phase();
    case ($urandom_range(
        5
    ))
      0: begin
        in_pct  = 90;
        out_pct = 20;
      end
      1: begin
        in_pct  = 20;
        out_pct = 90;
      end
      2: begin
        in_pct  = 50;
        out_pct = 50;
      end
      3: begin
        in_pct  = 100;
        out_pct = 100;
      end
      4: begin
        in_pct  = 100;
        out_pct = 0;
      end
      default: begin
        in_pct  = 0;
        out_pct = 100;
      end
    endcase
  endtask

  initial begin
    int unsigned seed;
    int unsigned reset_at[NumResets];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    for (int i = 0; i < NumDut; i++) begin
      pops[i] = 0;
      pass_through[i] = 0;
      full_pops[i] = 0;
      flushes[i] = 0;
    end
    for (int i = 0; i < NumResets; i++) reset_at[i] = $urandom_range(Cycles - 100, 100);
    in_pct  = 50;
    out_pct = 50;
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 97 == 0) pick_phase();
      for (int i = 0; i < NumResets; i++) begin
        if (cycle == reset_at[i]) begin
          // Asserted inside the cycle, away from both clock edges, and released the same way.
          #3 rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          #2 rst_n = 1'b1;
        end
      end
    end
    @(negedge clk);
    for (int i = 0; i < NumDut; i++) begin
      $display("fifo %0d (depth %0d, fall-through %0d): %0d pops, %0d pass-through,", i,
               DepthTab[i], FallThroughTab[i], pops[i], pass_through[i]);
      $display("fifo %0d: %0d pops from full, %0d flushes", i, full_pops[i], flushes[i]);
      if (pops[i] < MinPops) fail($sformatf("fifo %0d: only %0d pops checked", i, pops[i]));
      if (flushes[i] == 0) fail($sformatf("fifo %0d: flush never exercised", i));
      if (full_pops[i] == 0) fail($sformatf("fifo %0d: never popped when full", i));
      if (FallThroughTab[i] && pass_through[i] == 0) begin
        fail($sformatf("fifo %0d: pass-through never exercised", i));
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog: the test has a fixed length; running past it means a hang in the testbench.
  initial begin
    #(64'(Cycles + 1000) * 2 * HalfPeriod);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Cycles + 1000);
  end

endmodule
