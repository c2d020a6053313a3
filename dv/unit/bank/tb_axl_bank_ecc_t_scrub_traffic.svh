// Test scrub_traffic of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its
// module scope; it uses the body's state, requests and checks).
// Scrub steps under back-to-back read hits: a step that waited UrgentWait cycles goes ahead
// of requests, so steps keep being taken at no less than one per UrgentWait plus the
// interval and the passage.
task automatic t_scrub_traffic();
  line_t hot[$];
  longint steps0;
  longint t0;
  longint steps;
  longint span;
  set_test("scrub_traffic");
  for (int unsigned i = 0; i < 8; i++) begin
    hot.push_back(new_line($urandom_range(Sets - 1)));
    one(rd(hot[i], '0));
  end
  errq.delete();
  set_scrub(1'b1, 1);
  steps0 = n_scrub_obs;
  t0 = cycle;
  span = 6000;
  while (cycle - t0 < span) begin
    while (send_q.size() < 8) void'(rd(hot[$urandom_range(7)], '0));
    @(posedge clk);
  end
  steps = n_scrub_obs - steps0;
  set_scrub(1'b0, 1);
  wait_quiet();
  $display("scrub under traffic: %0d steps in %0d cycles", steps, span);
  if (steps < span / (longint'(UrgentWait) + 16)) begin
    fail($sformatf("%0d scrub steps in %0d cycles of traffic", steps, span));
  end
  expect_no_recs("scrub under traffic");
endtask
