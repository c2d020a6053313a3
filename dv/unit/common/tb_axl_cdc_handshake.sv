// Unit test of axl_cdc_handshake against the common-cell contract.
//
// Two instances with unrelated clocks: a fast source into a slow destination and the reverse.
// Random valid/ready on both sides; a queue model checks that every accepted payload arrives
// once, in order and intact, that nothing arrives that was not sent, that one transfer at a
// time is in flight (src_ready_o is low while two accepted payloads are undelivered: one may
// wait at the destination output while the next crosses), that dst_valid_o holds with a
// stable payload until taken and does not follow dst_ready_i within the cycle. Both domains are
// reset in the middle of traffic (asserted together, released each on its own clock); the source
// offers nothing until both are out of reset. At the end the source stops and everything accepted
// must be delivered.
module tb_axl_cdc_handshake;

  localparam int unsigned NumDut = 2;
  localparam int unsigned Width = 40;
  localparam time SrcHalfTab[NumDut] = '{5, 13};
  localparam time DstHalfTab[NumDut] = '{17, 4};
  localparam int unsigned Transfers = 3000;  // per instance, before the final drain
  localparam int unsigned NumResets = 5;
  localparam int unsigned DrainCycles = 200;  // destination cycles allowed for the drain

  int unsigned errors;
  bit rst_req;  // both domains of every instance in reset
  bit quiet;  // source offers nothing: reset pending or released only in one domain
  bit stop;  // final drain
  int unsigned delivered[NumDut];
  bit drained[NumDut];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  for (genvar g = 0; g < NumDut; g++) begin : gen_dut
    logic             src_clk;
    logic             dst_clk;
    logic             src_rst_n;
    logic             dst_rst_n;
    logic             src_valid;
    logic             src_ready;
    logic [Width-1:0] src_data;
    logic             dst_valid;
    logic             dst_ready;
    logic [Width-1:0] dst_data;

    initial begin
      src_clk = 1'b0;
      forever #(SrcHalfTab[g]) src_clk = ~src_clk;
    end

    initial begin
      dst_clk = 1'b0;
      #3;
      forever #(DstHalfTab[g]) dst_clk = ~dst_clk;
    end

    // Reset: asserted in both domains at once, released in each on its own falling edge. The
    // first assertion is a falling edge at time 1, so that flops of any initial value see it.
    initial begin
      src_rst_n = 1'b1;
      dst_rst_n = 1'b1;
      #1;
      forever begin
        src_rst_n = 1'b0;
        dst_rst_n = 1'b0;
        wait (rst_req == 1'b0);
        fork
          begin
            @(negedge src_clk);
            src_rst_n = 1'b1;
          end
          begin
            @(negedge dst_clk);
            dst_rst_n = 1'b1;
          end
        join
        wait (rst_req == 1'b1);
      end
    end

    axl_cdc_handshake #(
        .Width(Width)
    ) u_dut (
        .src_clk_i  (src_clk),
        .src_rst_ni (src_rst_n),
        .src_valid_i(src_valid),
        .src_ready_o(src_ready),
        .src_data_i (src_data),
        .dst_clk_i  (dst_clk),
        .dst_rst_ni (dst_rst_n),
        .dst_valid_o(dst_valid),
        .dst_ready_i(dst_ready),
        .dst_data_o (dst_data)
    );

    logic [Width-1:0] model[$];
    bit holding;
    int unsigned src_pct;
    int unsigned dst_pct;

    // Source side: inputs change on the falling edge of the source clock.
    initial begin
      src_valid = 1'b0;
      src_data  = '0;
      holding   = 1'b0;
      src_pct   = 50;
      forever begin
        @(negedge src_clk);
        if (!src_rst_n || quiet || stop) begin
          if (!src_rst_n) model.delete();
          if (!src_rst_n || !holding) begin
            src_valid = 1'b0;
            holding   = 1'b0;
          end
        end else if (!holding) begin
          if ($urandom_range(499) == 0) src_pct = $urandom_range(100, 10);
          src_valid = ($urandom_range(99) < src_pct);
          src_data  = {8'($urandom()), 32'($urandom())};
        end
        #1;
        if (src_rst_n && src_ready && model.size() > 1) begin
          fail($sformatf("cdc %0d: src_ready with %0d transfers undelivered", g, model.size()));
        end
        if (src_rst_n && src_valid && src_ready) model.push_back(src_data);
        holding = src_rst_n && src_valid && !src_ready;
      end
    end

    // Destination side: ready changes on the falling edge of the destination clock.
    initial begin
      automatic bit pending = 1'b0;  // dst_valid_o was high and not taken last cycle
      automatic logic [Width-1:0] pending_data = '0;
      dst_ready = 1'b0;
      dst_pct   = 50;
      forever begin
        @(negedge dst_clk);
        if (!dst_rst_n) begin
          dst_ready = 1'b0;
          pending   = 1'b0;
          continue;
        end
        if ($urandom_range(499) == 0) dst_pct = $urandom_range(100, 10);
        dst_ready = 1'b0;
        #1;
        begin
          automatic logic valid_unready = dst_valid;
          dst_ready = stop || ($urandom_range(99) < dst_pct);
          #1;
          if (dst_valid !== valid_unready) fail($sformatf("cdc %0d: dst_valid follows ready", g));
        end
        if (pending && (dst_valid !== 1'b1 || dst_data !== pending_data)) begin
          fail($sformatf("cdc %0d: dst_valid dropped or payload changed before the transfer", g));
        end
        if (dst_valid && dst_ready) begin
          if (model.size() == 0) begin
            fail($sformatf("cdc %0d: delivered %h that was never sent", g, dst_data));
          end else begin
            if (dst_data !== model[0]) begin
              fail($sformatf("cdc %0d: delivered %h, expected %h", g, dst_data, model[0]));
            end
            void'(model.pop_front());
          end
          delivered[g]++;
        end
        pending = dst_valid && !dst_ready;
        pending_data = dst_data;
      end
    end

    // Final drain: with the source stopped, everything accepted arrives.
    initial begin
      wait (stop);
      repeat (DrainCycles) @(negedge dst_clk);
      if (model.size() != 0) fail($sformatf("cdc %0d: %0d transfers lost", g, model.size()));
      drained[g] = 1'b1;
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    stop = 1'b0;
    rst_req = 1'b1;
    for (int i = 0; i < NumDut; i++) begin
      delivered[i] = 0;
      drained[i]   = 1'b0;
    end
    for (int r = 0; r <= NumResets; r++) begin
      // Both domains enter reset together, between clock edges; each leaves on its own clock.
      quiet = 1'b1;
      repeat ($urandom_range(40, 1)) #1;
      rst_req = 1'b1;
      #200;
      rst_req = 1'b0;
      #200;
      quiet = 1'b0;
      // Run until each instance has delivered its share of this segment.
      wait (delivered[0] >= Transfers * (r + 1) / (NumResets + 1)
            && delivered[1] >= Transfers * (r + 1) / (NumResets + 1));
      repeat ($urandom_range(300)) #1;
    end
    stop = 1'b1;
    wait (drained.and());
    for (int i = 0; i < NumDut; i++) begin
      $display("cdc %0d (source half period %0d, destination %0d): %0d transfers", i,
               SrcHalfTab[i], DstHalfTab[i], delivered[i]);
      if (delivered[i] < Transfers) fail($sformatf("cdc %0d: only %0d transfers", i, delivered[i]));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #5000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
