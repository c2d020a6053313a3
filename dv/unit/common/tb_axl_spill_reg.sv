// Unit test of axl_spill_reg against the common-cell contract.
//
// Two widths, driven with random valid/ready in rate phases and checked against a queue model:
// order and content, at most two entries held, out_valid_o high exactly while an entry is
// held, in_ready_o low when two are held and high when none is, and one transfer per cycle on
// both sides when both sides are always active. The contract says every path between the sides
// is cut and that in_ready_o and out_valid_o come from flops: after the falling clock edge the
// testbench changes every input and checks that in_ready_o, out_valid_o and out_data_o keep
// the values they had before. An asynchronous reset lands in the middle of traffic.
module tb_axl_spill_reg;

  localparam int unsigned NumDut = 2;
  localparam int unsigned WidthTab[NumDut] = '{8, 33};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned MinPops = 10000;  // per instance
  localparam int unsigned PhaseLen = 97;
  localparam int unsigned NumResets = 6;
  localparam time HalfPeriod = 5;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned in_pct;
  int unsigned out_pct;
  bit saturated;  // both sides active every cycle in this phase
  int unsigned errors;
  int unsigned pops[NumDut];
  int unsigned phase_pops[NumDut];
  int unsigned full_phases[NumDut];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  for (genvar g = 0; g < NumDut; g++) begin : gen_dut
    localparam int unsigned Width = WidthTab[g];

    logic             in_valid;
    logic             in_ready;
    logic [Width-1:0] in_data;
    logic             out_valid;
    logic             out_ready;
    logic [Width-1:0] out_data;

    axl_spill_reg #(
        .Width(Width)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .test_mode_i(1'b0),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );

    logic [Width-1:0] model[$];
    bit holding;

    always @(negedge rst_n) begin
      #1;
      if (out_valid !== 1'b0) fail($sformatf("spill %0d: out_valid right after reset", g));
    end

    initial begin
      in_valid  = 1'b0;
      in_data   = '0;
      out_ready = 1'b0;
      holding   = 1'b0;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          model.delete();
          holding   = 1'b0;
          in_valid  = 1'b0;
          out_ready = 1'b0;
          continue;
        end
        probe_registered_outputs();
        if (!holding) begin
          in_valid = ($urandom_range(99) < in_pct);
          in_data  = Width'({$urandom(), $urandom()});
        end
        out_ready = ($urandom_range(99) < out_pct);
        #1;
        check_cycle();
      end
    end

    // Every input takes a random value; no output may follow within the cycle.
    task automatic probe_registered_outputs();
      automatic logic in_ready_q = in_ready;
      automatic logic out_valid_q = out_valid;
      automatic logic [Width-1:0] out_data_q = out_data;
      automatic logic in_valid_q = in_valid;
      automatic logic [Width-1:0] in_data_q = in_data;
      in_valid  = 1'($urandom());
      in_data   = Width'({$urandom(), $urandom()});
      out_ready = 1'($urandom());
      #1;
      if (in_ready !== in_ready_q) fail($sformatf("spill %0d: in_ready follows inputs", g));
      if (out_valid !== out_valid_q) fail($sformatf("spill %0d: out_valid follows inputs", g));
      if (out_valid_q && out_data !== out_data_q) begin
        fail($sformatf("spill %0d: out_data follows inputs", g));
      end
      in_valid = in_valid_q;
      in_data  = in_data_q;
    endtask

    task automatic check_cycle();
      automatic int unsigned held = model.size();
      if (held > 2) fail($sformatf("spill %0d: %0d entries accepted and not delivered", g, held));
      if (out_valid !== (held > 0)) begin
        fail($sformatf("spill %0d: out_valid %b with %0d held", g, out_valid, held));
      end
      if (held == 2 && in_ready !== 1'b0) fail($sformatf("spill %0d: in_ready when full", g));
      if (held == 0 && in_ready !== 1'b1) fail($sformatf("spill %0d: not ready when empty", g));
      if (out_valid && out_ready) begin
        if (held == 0) begin
          fail($sformatf("spill %0d: output transfer with nothing held", g));
        end else begin
          if (out_data !== model[0]) begin
            fail($sformatf("spill %0d: delivered %h, expected %h", g, out_data, model[0]));
          end
          void'(model.pop_front());
        end
        pops[g]++;
        phase_pops[g]++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
      holding = in_valid && !in_ready;
    endtask
  end

  task automatic pick_phase();
    saturated = 1'b0;
    case ($urandom_range(
        4
    ))
      0: begin
        in_pct  = 90;
        out_pct = 30;
      end
      1: begin
        in_pct  = 30;
        out_pct = 90;
      end
      2: begin
        in_pct  = 60;
        out_pct = 60;
      end
      default: begin
        in_pct = 100;
        out_pct = 100;
        saturated = 1'b1;
      end
    endcase
  endtask

  // A saturated phase delivers one entry per cycle after the first few.
  task automatic end_phase(bit interrupted);
    for (int i = 0; i < NumDut; i++) begin
      if (saturated && !interrupted) begin
        full_phases[i]++;
        if (phase_pops[i] < PhaseLen - 4) begin
          fail($sformatf(
               "spill %0d: %0d transfers in %0d saturated cycles", i, phase_pops[i], PhaseLen));
        end
      end
      phase_pops[i] = 0;
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned reset_at[NumResets];
    bit interrupted;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    for (int i = 0; i < NumDut; i++) begin
      pops[i] = 0;
      phase_pops[i] = 0;
      full_phases[i] = 0;
    end
    for (int i = 0; i < NumResets; i++) reset_at[i] = $urandom_range(Cycles - 100, 100);
    in_pct = 50;
    out_pct = 50;
    saturated = 1'b0;
    interrupted = 1'b0;
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % PhaseLen == 0) begin
        end_phase(interrupted);
        interrupted = 1'b0;
        pick_phase();
      end
      for (int i = 0; i < NumResets; i++) begin
        if (cycle == reset_at[i]) begin
          #3 rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          #3 rst_n = 1'b1;
          interrupted = 1'b1;
        end
      end
    end
    @(negedge clk);
    for (int i = 0; i < NumDut; i++) begin
      $display("spill %0d (width %0d): %0d transfers, %0d saturated phases", i, WidthTab[i],
               pops[i], full_phases[i]);
      if (pops[i] < MinPops) fail($sformatf("spill %0d: only %0d transfers checked", i, pops[i]));
      if (full_phases[i] == 0) fail($sformatf("spill %0d: no saturated phase ran", i));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(Cycles + 1000) * 2 * HalfPeriod);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Cycles + 1000);
  end

endmodule
