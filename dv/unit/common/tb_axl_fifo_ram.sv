// Unit test of axl_fifo_ram against the common-cell contract (common cells document,
// "RAM-backed FIFO"): the ports and the FallThrough = 0 behaviour of axl_fifo, for Depth of 2
// or more entries.
//
// Four instances (Width x Depth): 16 x 2, 70 x 5, 9 x 16 and 32 x 100. Each is driven with
// random valid/ready in phases of random length (up to several hundred cycles, so that the
// deep instance runs long at full and at empty): fill, drain, balanced, saturated (in_valid_i
// and out_ready_i high throughout), stalled and starved. Every cycle it is checked against a
// queue model: count_o = entries held, out_valid_o = (count_o != 0), in_ready_o =
// (count_o < Depth), out_data_o = the oldest entry whenever out_valid_o is high (order and
// data), out_data_o kept while out_valid_o && !out_ready_i, the one-cycle latency of a push
// into an empty FIFO (out_valid_o still low in the cycle of that push), no push taken when
// full even in the cycle of a pop, and flush_i (at random, also in cycles with a push or a pop)
// emptying the FIFO at the next edge and dropping that cycle's push and pop. Inside each cycle
// in_valid_i and out_ready_i are first driven low and then to their values: no output may
// change (all outputs come from state). In a saturated phase every cycle after the first must
// both push and pop; a simultaneous push and pop must have been seen at every fill level from
// 1 to Depth - 1, a push at level 0 and a pop at level Depth. An asynchronous reset lands in
// the middle of traffic a few times. Inputs change after the falling edge and outputs are
// sampled before the rising one, so no check races the flops.
module tb_axl_fifo_ram;

  localparam int unsigned NumDut = 4;
  localparam int unsigned WidthTab[NumDut] = '{16, 70, 9, 32};
  localparam int unsigned DepthTab[NumDut] = '{2, 5, 16, 100};
  localparam int unsigned MaxDepth = 100;
  localparam int unsigned Cycles = 80000;
  localparam int unsigned MinPops = 10000;  // per instance
  localparam int unsigned NumResets = 4;
  localparam time HalfPeriod = 5;

  typedef enum int unsigned {
    PhFill,
    PhDrain,
    PhBalanced,
    PhSaturated,
    PhStalled,
    PhStarved
  } phase_e;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned pops[NumDut];
  int unsigned sat_cycles[NumDut];  // saturated cycles after the first of their phase
  int unsigned flushes[NumDut];
  int unsigned flush_push[NumDut];  // flushes in a cycle with a push
  int unsigned flush_pop[NumDut];  // flushes in a cycle with a pop
  int unsigned full_stall[NumDut];  // cycles full with in_valid_i and out_ready_i high
  int unsigned empty_push[NumDut];  // pushes into an empty FIFO
  int unsigned max_level[NumDut];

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
    localparam int unsigned Depth = DepthTab[g];
    localparam int unsigned CntW = $clog2(Depth + 1);

    logic             flush;
    logic             in_valid;
    logic             in_ready;
    logic [Width-1:0] in_data;
    logic             out_valid;
    logic             out_ready;
    logic [Width-1:0] out_data;
    logic [ CntW-1:0] count;

    axl_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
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
    phase_e phase;
    int unsigned phase_left;  // cycles left in the phase
    int unsigned phase_age;  // cycles of the phase so far (0: its first cycle)
    bit [MaxDepth:0] both_at;  // fill levels at which a push and a pop happened together
    bit push_at_empty;
    bit pop_at_full;
    // The head and whether it was left unpopped, for the stability check.
    logic [Width-1:0] last_head;
    bit last_stalled;

    // Asynchronous reset: outputs clear before the next clock edge.
    always @(negedge rst_n) begin
      #1;
      if (count !== '0) fail($sformatf("fifo_ram %0d: count %0d right after reset", g, count));
      if (out_valid !== 1'b0) fail($sformatf("fifo_ram %0d: out_valid in reset", g));
      if (in_ready !== 1'b1) fail($sformatf("fifo_ram %0d: in_ready low in reset", g));
    end

    function automatic logic [Width-1:0] rand_data();
      return Width'({$urandom(), $urandom(), $urandom()});
    endfunction

    task automatic new_phase();
      phase_age = 0;
      phase = phase_e'($urandom_range(5, 0));
      // Long phases at full and empty rates so that the deep instance stays there a while.
      phase_left = (phase == PhSaturated || phase == PhBalanced) ? $urandom_range(400, 4) :
          $urandom_range(3 * Depth + 200, 1);
    endtask

    function automatic int unsigned in_pct();
      case (phase)
        PhFill: return 90;
        PhDrain: return 20;
        PhBalanced: return 50;
        PhSaturated: return 100;
        PhStalled: return 100;
        default: return 0;
      endcase
    endfunction

    function automatic int unsigned out_pct();
      case (phase)
        PhFill: return 20;
        PhDrain: return 90;
        PhBalanced: return 50;
        PhSaturated: return 100;
        PhStalled: return 0;
        default: return 100;
      endcase
    endfunction

    initial begin
      automatic logic v_final;
      automatic logic r_final;
      automatic logic v0;
      automatic logic r0;
      automatic logic [Width-1:0] d0;
      automatic logic [CntW-1:0] c0;
      flush = 1'b0;
      in_valid = 1'b0;
      in_data = '0;
      out_ready = 1'b0;
      holding = 1'b0;
      both_at = '0;
      push_at_empty = 1'b0;
      pop_at_full = 1'b0;
      last_stalled = 1'b0;
      last_head = '0;
      new_phase();
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          model.delete();
          holding = 1'b0;
          last_stalled = 1'b0;
          flush = 1'b0;
          in_valid = 1'b0;
          out_ready = 1'b0;
          new_phase();
          continue;
        end
        if (phase_left == 0) new_phase();
        phase_left--;
        // Source: a valid that was not accepted stays with its payload.
        if (!holding) begin
          v_final = ($urandom_range(99) < in_pct());
          in_data = rand_data();
        end else begin
          v_final = 1'b1;
        end
        r_final = ($urandom_range(99) < out_pct());
        // A flush at random, with or without a push and a pop, never in a saturated phase
        // (whose throughput is measured).
        flush = (phase != PhSaturated) && ($urandom_range(999) < 4);
        // No output may depend on in_valid_i or out_ready_i: drive them low, sample, then
        // drive their values and compare.
        in_valid = 1'b0;
        out_ready = 1'b0;
        #1;
        v0 = out_valid;
        r0 = in_ready;
        d0 = out_data;
        c0 = count;
        in_valid = v_final;
        out_ready = r_final;
        #1;
        if (out_valid !== v0 || in_ready !== r0 || count !== c0 || (v0 && out_data !== d0)) begin
          fail($sformatf("fifo_ram %0d: an output depends on in_valid_i or out_ready_i", g));
        end
        check_cycle();
        phase_age++;
      end
    end

    task automatic check_cycle();
      automatic int unsigned held = model.size();
      automatic bit push;
      automatic bit pop;
      if (count !== CntW'(held)) begin
        fail($sformatf("fifo_ram %0d: count %0d, model %0d", g, count, held));
      end
      if (out_valid !== (held > 0)) begin
        fail($sformatf("fifo_ram %0d: out_valid %b, model holds %0d", g, out_valid, held));
      end
      if (in_ready !== (held < Depth)) begin
        fail($sformatf("fifo_ram %0d: in_ready %b with %0d of %0d held", g, in_ready, held, Depth));
      end
      if (held > 0 && out_data !== model[0]) begin
        fail($sformatf("fifo_ram %0d: head %h, expected %h (%0d held)", g, out_data, model[0], held
             ));
      end
      if (last_stalled && out_data !== last_head) begin
        fail($sformatf(
             "fifo_ram %0d: head changed from %h to %h without a pop", g, last_head, out_data));
      end
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;
      if (held > max_level[g]) max_level[g] = held;
      if (pop) pops[g]++;
      if (push && held == 0) empty_push[g]++;
      if (in_valid && out_ready && held == Depth) full_stall[g]++;
      if (push && pop && held < Depth) both_at[held] = 1'b1;
      if (push && held == 0) push_at_empty = 1'b1;
      if (pop && held == Depth) pop_at_full = 1'b1;
      // Saturated phase: one entry in and one out in every cycle after the first.
      if (phase == PhSaturated && phase_age > 0) begin
        sat_cycles[g]++;
        if (!push || !pop) begin
          fail($sformatf(
               "fifo_ram %0d: saturated cycle %0d of its phase with push %b pop %b, %0d held",
               g,
               phase_age,
               push,
               pop,
               held
               ));
        end
      end
      if (flush) begin
        model.delete();
        flushes[g]++;
        if (push) flush_push[g]++;
        if (pop) flush_pop[g]++;
        last_stalled = 1'b0;
      end else begin
        if (pop) void'(model.pop_front());
        if (push) model.push_back(in_data);
        last_stalled = out_valid && !out_ready;
        last_head = out_data;
      end
      // A pushed item is gone even when the flush dropped it.
      holding = in_valid && !in_ready;
    endtask

    // End-of-run coverage of this instance.
    function automatic void report();
      automatic int unsigned missing = 0;
      $display("fifo_ram %0d (%0d x %0d): %0d pops, %0d saturated cycles, %0d pushes into empty,",
               g, Width, Depth, pops[g], sat_cycles[g], empty_push[g]);
      $display("fifo_ram %0d: %0d flushes (%0d with a push, %0d with a pop), %0d full stalls,", g,
               flushes[g], flush_push[g], flush_pop[g], full_stall[g]);
      for (int unsigned l = 1; l < Depth; l++) if (!both_at[l]) missing++;
      $display("fifo_ram %0d: highest level %0d, %0d levels without a push and pop together", g,
               max_level[g], missing);
      if (pops[g] < MinPops) fail($sformatf("fifo_ram %0d: only %0d pops checked", g, pops[g]));
      if (missing != 0 || !push_at_empty || !pop_at_full) begin
        fail($sformatf("fifo_ram %0d: fill levels not all exercised", g));
      end
      if (sat_cycles[g] < 1000) fail($sformatf("fifo_ram %0d: too few saturated cycles", g));
      if (flush_push[g] == 0 || flush_pop[g] == 0) begin
        fail($sformatf("fifo_ram %0d: flush with a push or a pop never exercised", g));
      end
      if (full_stall[g] == 0 || empty_push[g] == 0) begin
        fail($sformatf("fifo_ram %0d: full or empty never reached under traffic", g));
      end
    endfunction
  end

  initial begin
    int unsigned seed;
    int unsigned reset_at[NumResets];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    for (int i = 0; i < NumDut; i++) begin
      pops[i] = 0;
      sat_cycles[i] = 0;
      flushes[i] = 0;
      flush_push[i] = 0;
      flush_pop[i] = 0;
      full_stall[i] = 0;
      empty_push[i] = 0;
      max_level[i] = 0;
    end
    for (int i = 0; i < NumResets; i++) reset_at[i] = $urandom_range(Cycles - 100, 100);
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #3 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < NumResets; i++) begin
        if (cycle == reset_at[i]) begin
          // Asserted inside the cycle, away from both clock edges, and released the same way.
          #3 rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          #3 rst_n = 1'b1;
        end
      end
    end
    @(negedge clk);
    gen_dut[0].report();
    gen_dut[1].report();
    gen_dut[2].report();
    gen_dut[3].report();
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
