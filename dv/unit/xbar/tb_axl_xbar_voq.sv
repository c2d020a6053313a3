// Unit test of axl_xbar_voq, the crossbar's input side of one requester, against the crossbar
// microarchitecture ("Queues per requester", "Head-of-line blocking", "Ordering").
//
// Three instances: a Gateway port (4 banks, 16 shared header entries, data), a smoke-point port
// (2 banks, 8 entries, data) and the Gateway prefetcher (4 banks, 8 entries, no data). Each is
// driven with random requests (bank, operation, header, data), random idle cycles and random
// out_ready_i per bank in phases, some with one or two banks stalled for long stretches, and
// checked every cycle against a model of per-bank queues in acceptance order:
//   1 delivery: every accepted request reaches its bank once, unchanged, in acceptance order;
//   2 acceptance: in_ready_o high iff fewer than BufDepth requests are stored and, for an
//     operation with data, none with data waits for that bank;
//   3 pass-through: a request for a bank with nothing waiting is presented in its own cycle;
//   4 no head-of-line blocking across banks (events counted, minimum required);
//   5 head stability: a presented head that is not taken stays the same;
//   6 coverage of the full buffer, a deep bank, several takes per cycle, slot refusals;
//   7 no path from out_ready_i to in_ready_o or out_valid_o.
// Inputs change on the falling clock edge and outputs are sampled before the rising one;
// asynchronous resets are applied in the middle of traffic.
module tb_axl_xbar_voq;

  import axl_pkg::*;
  import axl_xbar_pkg::*;

  localparam int unsigned NumDut = 3;
  localparam int unsigned NumBanksTab[NumDut] = '{4, 2, 4};
  localparam int unsigned BufDepthTab[NumDut] = '{16, 8, 8};
  localparam bit HasDataTab[NumDut] = '{1'b1, 1'b1, 1'b0};
  localparam axl_src_e SrcTab[NumDut] = '{AXL_SRC_PORT1, AXL_SRC_PORT2, AXL_SRC_PF};
  localparam int unsigned NumChecks = 7;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned NumResets = 3;
  localparam int unsigned MaxPrinted = 40;  // error messages printed; the rest only counted
  localparam time HalfPeriod = 5;

  localparam int unsigned HdrW = $bits(axl_req_cmd_t);
  localparam int unsigned HdrWords = (HdrW + 31) / 32;  // random words shifted in
  localparam int unsigned DataW = $bits(axl_req_data_t);
  localparam int unsigned DataWords = (DataW + 31) / 32;

  // Operations with and without data (axl_pkg::op_has_data).
  localparam int unsigned NumDataOps = 3;
  localparam axl_op_e DataOps[NumDataOps] = '{AXL_OP_WRITE, AXL_OP_ATOMIC, AXL_OP_SPM_WRITE};
  localparam int unsigned NumPlainOps = 7;
  localparam axl_op_e PlainOps[NumPlainOps] = '{
      AXL_OP_READ,
      AXL_OP_PREFETCH,
      AXL_OP_CLEAN,
      AXL_OP_INVAL,
      AXL_OP_CLEAN_INVAL,
      AXL_OP_SPM_READ,
      AXL_OP_SYNC
  };
  // Share of operations with data in a phase, in percent.
  localparam int unsigned DataPctTab[4] = '{0, 20, 50, 80};

  // One accepted request as the model holds it.
  typedef struct {
    axl_req_cmd_t  hdr;
    axl_req_data_t data;
    bit            has_data;
    int unsigned   seq;       // acceptance number within its instance
  } rec_t;

  logic clk;
  logic rst_n;
  bit draining;  // end of the test: no new request, every bank ready
  int unsigned errors;
  int unsigned printed;
  int unsigned check_fails[NumDut][NumChecks+1];

  // The end-of-test verdicts are always printed (at_end), the per-cycle ones up to MaxPrinted.
  function automatic void fail(int unsigned dut, int unsigned check, string msg, bit at_end = 0);
    errors++;
    check_fails[dut][check]++;
    if (at_end || printed < MaxPrinted) begin
      printed++;
      $error("voq %0d [check %0d] %s", dut, check, msg);
    end
  endfunction

  function automatic axl_req_cmd_t rand_hdr(bit aux, axl_src_e src, bit data_op);
    logic [HdrW-1:0] raw;
    axl_req_cmd_t h;
    for (int i = 0; i < HdrWords; i++) raw = {raw[HdrW-33:0], $urandom()};
    h = axl_req_cmd_t'(raw);
    if (data_op) h.op = DataOps[$urandom_range(NumDataOps-1)];
    else h.op = PlainOps[$urandom_range(NumPlainOps-1)];
    h.src       = src;
    h.amo_op    = axl_amo_op_e'($urandom_range(9));
    // The bank's own fields: zero in every request a requester sends.
    h.wd        = '0;
    h.full_line = 1'b0;
    // An auxiliary requester drives only the fields of xbar_aux_t.
    if (aux) h = join_aux(hdr_to_aux(h), src);
    return h;
  endfunction

  function automatic axl_req_data_t rand_data();
    logic [DataW-1:0] raw;
    for (int i = 0; i < DataWords; i++) raw = {raw[DataW-33:0], $urandom()};
    return axl_req_data_t'(raw);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  for (genvar g = 0; g < NumDut; g++) begin : gen_dut
    localparam int unsigned NumBanks = NumBanksTab[g];
    localparam int unsigned BufDepth = BufDepthTab[g];
    localparam bit HasData = HasDataTab[g];
    localparam axl_src_e Src = SrcTab[g];
    localparam int unsigned BankIdxW = idx_w(NumBanks);

    logic                         in_valid;
    logic                         in_ready;
    axl_req_cmd_t                 in_hdr;
    axl_req_data_t                in_data;
    logic          [BankIdxW-1:0] in_bank;
    logic          [NumBanks-1:0] out_valid;
    logic          [NumBanks-1:0] out_ready;
    axl_req_cmd_t  [NumBanks-1:0] out_hdr;
    axl_req_data_t [NumBanks-1:0] out_data;

    axl_xbar_voq #(
        .NumBanks(NumBanks),
        .BufDepth(BufDepth),
        .HasData (HasData),
        .AuxSrc  (AXL_SRC_PF)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .test_mode_i(1'b0),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_hdr_i   (in_hdr),
        .in_data_i  (in_data),
        .in_bank_i  (in_bank),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_hdr_o  (out_hdr),
        .out_data_o (out_data)
    );

    // Model: the requests accepted and not yet taken, per bank in acceptance order.
    rec_t q[NumBanks][$];
    int unsigned seq;
    bit holding;  // the request offered last cycle was refused: offer it again unchanged
    bit after_reset;  // first request after a reset: a data operation, offered at once
    int unsigned held_start;  // requests stored at the start of the cycle last checked

    // Head stability: the head presented and not taken in the previous cycle.
    bit prev_valid[NumBanks];
    axl_req_cmd_t prev_hdr[NumBanks];
    axl_req_data_t prev_data[NumBanks];
    bit prev_data_op[NumBanks];

    // Phase of the stimulus.
    int unsigned phase_left;
    int unsigned in_pct;  // probability in percent that a request is offered
    int unsigned data_pct;  // probability in percent of an operation with data
    int unsigned stall_bias;  // probability in percent that a request targets a stalled bank
    int unsigned ready_pct[NumBanks];
    logic [NumBanks-1:0] stalled;

    // Counters.
    int unsigned n_acc;
    int unsigned n_take;
    int unsigned n_pass;
    int unsigned n_pass_data;
    int unsigned n_store_data;
    int unsigned n_dropped;
    int unsigned n_resets;
    int unsigned n_busy_resets;  // resets with requests stored
    int unsigned n_post_reset;
    int unsigned n_hol_accept;  // accepted for another bank while a stalled bank holds requests
    int unsigned n_hol_overtake;  // taken ahead of an older request waiting at a stalled bank
    int unsigned n_full;  // cycles with every entry holding a request
    int unsigned n_full_refused;
    int unsigned n_deep;  // cycles with one bank holding more than half of the entries
    int unsigned n_multi;  // cycles with two or more banks taking
    int unsigned n_slot_refused;  // data operation refused for its slot, buffer with room
    int unsigned n_stable;  // heads checked for stability

    // The helpers index with 32-bit integers and print part of a header.
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic int unsigned stored();
      int unsigned n = 0;
      for (int k = 0; k < NumBanks; k++) n += q[k].size();
      return n;
    endfunction

    function automatic bit slot_busy(int unsigned k);
      for (int i = 0; i < q[k].size(); i++) if (q[k][i].has_data) return 1'b1;
      return 1'b0;
    endfunction

    function automatic string hdr_str(axl_req_cmd_t h);
      return $sformatf("op %0d addr %h tag %0d", h.op, h.addr, h.tag);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Phases: random readiness, congestion at one or two banks, every bank stalled (the buffer
    // fills), every bank ready, a nearly idle input.
    task automatic pick_phase();
      automatic int unsigned mode = $urandom_range(10);
      automatic int unsigned nstall;
      stalled    = '0;
      stall_bias = 0;
      data_pct   = 0;
      if (HasData) data_pct = DataPctTab[$urandom_range(3)];
      for (int k = 0; k < NumBanks; k++) ready_pct[k] = $urandom_range(100, 30);
      in_pct = $urandom_range(100, 30);
      case (mode)
        0, 1, 2: phase_left = $urandom_range(300, 100);
        3, 4, 5, 6: begin
          // Congestion: one or two banks take almost nothing for a long stretch; the others
          // take at random or always.
          nstall = (mode >= 5 && NumBanks > 2) ? 2 : 1;
          while ($countones(stalled) < nstall) stalled[$urandom_range(NumBanks-1)] = 1'b1;
          stall_bias = $urandom_range(20, 2);
          if (data_pct > 50) data_pct = 50;
          for (int k = 0; k < NumBanks; k++) begin
            if (stalled[k]) ready_pct[k] = $urandom_range(10);
            else if ($urandom_range(1) == 0) ready_pct[k] = 100;
          end
          phase_left = $urandom_range(800, 200);
        end
        7: begin
          for (int k = 0; k < NumBanks; k++) ready_pct[k] = 0;
          in_pct = 100;
          phase_left = $urandom_range(60, 20);
        end
        8, 9: begin
          for (int k = 0; k < NumBanks; k++) ready_pct[k] = 100;
          in_pct = 100;
          phase_left = $urandom_range(300, 100);
        end
        default: begin
          in_pct = $urandom_range(20, 2);
          phase_left = $urandom_range(200, 50);
        end
      endcase
    endtask

    task automatic new_request();
      automatic bit data_op = HasData && (after_reset || ($urandom_range(99) < data_pct));
      automatic logic [BankIdxW-1:0] bank;
      if (stalled != '0 && $urandom_range(99) < stall_bias) begin
        do bank = BankIdxW'($urandom_range(NumBanks - 1)); while (!stalled[bank]);
      end else begin
        bank = BankIdxW'($urandom_range(NumBanks - 1));
      end
      in_bank = bank;
      in_hdr  = rand_hdr(!HasData, Src, data_op);
      in_data = rand_data();
    endtask

    // Asynchronous reset: every request held is dropped; nothing is presented in reset.
    initial
      forever begin
        @(negedge rst_n);
        // Counted from the start of the cycle: the model was already updated for a clock edge
        // that the reset prevents.
        if (held_start > 0) n_busy_resets++;
        n_dropped += held_start;
        held_start = 0;
        for (int k = 0; k < NumBanks; k++) begin
          q[k].delete();
          prev_valid[k] = 1'b0;
        end
        in_valid = 1'b0;
        out_ready = '0;
        holding = 1'b0;
        after_reset = 1'b1;
        n_resets++;
        #1;
        if (out_valid !== '0) fail(g, 1, $sformatf("out_valid %b in reset", out_valid));
      end

    initial begin
      seq = 0;
      held_start = 0;
      n_acc = 0;
      n_take = 0;
      n_pass = 0;
      n_pass_data = 0;
      n_store_data = 0;
      n_dropped = 0;
      n_resets = 0;
      n_busy_resets = 0;
      n_post_reset = 0;
      n_hol_accept = 0;
      n_hol_overtake = 0;
      n_full = 0;
      n_full_refused = 0;
      n_deep = 0;
      n_multi = 0;
      n_slot_refused = 0;
      n_stable = 0;
      for (int c = 0; c <= NumChecks; c++) check_fails[g][c] = 0;
      holding = 1'b0;
      after_reset = 1'b0;
      phase_left = 0;
      in_valid = 1'b0;
      in_hdr = '0;
      in_data = '0;
      in_bank = '0;
      out_ready = '0;
      stalled = '0;
      for (int k = 0; k < NumBanks; k++) prev_valid[k] = 1'b0;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          in_valid  = 1'b0;
          out_ready = '0;
          continue;
        end
        if (phase_left == 0) pick_phase();
        phase_left--;
        // Source: a refused request stays offered with its payload.
        if (!holding) begin
          in_valid = !draining && (after_reset || ($urandom_range(99) < in_pct));
          if (in_valid) new_request();
        end
        // Check 7 probe: the opposite of this cycle's readiness first.
        for (int k = 0; k < NumBanks; k++) begin
          out_ready[k] = draining || ($urandom_range(99) < ready_pct[k]);
        end
        out_ready = ~out_ready;
        #1;
        begin
          automatic logic probe_ready = in_ready;
          automatic logic [NumBanks-1:0] probe_valid = out_valid;
          out_ready = ~out_ready;
          #1;
          if (in_ready !== probe_ready) fail(g, 7, "in_ready_o depends on out_ready_i");
          if (out_valid !== probe_valid) fail(g, 7, "out_valid_o depends on out_ready_i");
        end
        check_cycle();
      end
    end

    task automatic check_cycle();
      automatic int unsigned held = stored();
      /* verilator lint_off UNUSEDSIGNAL */  // an index
      automatic int unsigned bank = 32'(in_bank);
      /* verilator lint_on UNUSEDSIGNAL */
      automatic bit in_data_op = HasData && op_has_data(in_hdr.op);
      automatic bit exp_ready;
      automatic bit busy_in;  // an operation with data waits for the input's bank
      automatic bit acc;
      automatic bit take[NumBanks];
      automatic int unsigned ntake = 0;
      automatic int unsigned oldest_stalled = '1;  // seq of the oldest request at a stalled bank
      automatic bit stall_waiting = 1'b0;
      automatic int unsigned held_k[NumBanks];
      automatic string m;
      automatic bit in_taken = 1'b0;  // the accepted request was taken past waiting ones
      held_start = held;
      for (int k = 0; k < NumBanks; k++) held_k[k] = q[k].size();

      // Check 5: a head presented and not taken stays.
      for (int k = 0; k < NumBanks; k++) begin
        if (prev_valid[k]) begin
          n_stable++;
          if (out_valid[k] !== 1'b1) begin
            fail(g, 5, $sformatf("bank %0d: head withdrawn before it was taken", k));
          end else if (out_hdr[k] !== prev_hdr[k]) begin
            m = $sformatf("bank %0d: head changed from %s", k, hdr_str(prev_hdr[k]));
            fail(g, 5, {m, " to ", hdr_str(out_hdr[k])});
          end else if (prev_data_op[k] && out_data[k] !== prev_data[k]) begin
            fail(g, 5, $sformatf("bank %0d: data of the head changed", k));
          end
        end
      end

      // Check 2: acceptance, both ways, whenever a request is offered.
      busy_in   = slot_busy(bank);
      exp_ready = (held < BufDepth) && !(in_data_op && busy_in);
      if (in_valid) begin
        if (after_reset) n_post_reset++;
        if (held == BufDepth) n_full_refused++;
        if (in_data_op && held < BufDepth && busy_in) n_slot_refused++;
        if (in_ready !== exp_ready) begin
          m = $sformatf("in_ready %b, expected %b: %0d of %0d stored,", in_ready, exp_ready, held,
                        BufDepth);
          m = {m, $sformatf(" bank %0d, data op %0d, slot busy %0d", bank, in_data_op, busy_in)};
          fail(g, 2, m);
        end
      end
      acc = in_valid && in_ready;

      // Checks 1 and 3: what each bank presents.
      for (int k = 0; k < NumBanks; k++) begin
        automatic bit exp_valid = (q[k].size() > 0) || (acc && bank == k);
        take[k] = out_valid[k] && out_ready[k];
        if (take[k]) ntake++;
        if (q[k].size() > 0) begin
          if (out_valid[k] !== 1'b1) begin
            fail(g, 1, $sformatf("bank %0d: stored head not presented", k));
          end else if (!take[k] && out_hdr[k] !== q[k][0].hdr) begin
            // A taken head is compared below; a waiting head must already be the oldest.
            m = $sformatf("bank %0d: head %s, expected #%0d", k, hdr_str(out_hdr[k]), q[k][0].seq);
            fail(g, 1, {m, " ", hdr_str(q[k][0].hdr)});
          end
        end else if (acc && bank == k) begin
          if (out_valid[k] !== 1'b1) begin
            fail(g, 3, $sformatf("bank %0d: empty, request not presented in its cycle", k));
          end else if (out_hdr[k] !== in_hdr) begin
            m = $sformatf("bank %0d: passing %s", k, hdr_str(in_hdr));
            fail(g, 3, {m, " presented as ", hdr_str(out_hdr[k])});
          end else if (in_data_op && out_data[k] !== in_data) begin
            fail(g, 3, $sformatf("bank %0d: data of the passing request changed", k));
          end
        end else if (out_valid[k] !== exp_valid) begin
          fail(g, 1, $sformatf("bank %0d: presents a request that was never accepted", k));
        end
      end

      // Check 4 and coverage: a stalled bank holding requests, with room left in the buffer.
      for (int k = 0; k < NumBanks; k++) begin
        if (stalled[k] && q[k].size() > 0 && held < BufDepth) begin
          stall_waiting = 1'b1;
          if (q[k][0].seq < oldest_stalled) oldest_stalled = q[k][0].seq;
        end
        if (q[k].size() > BufDepth / 2) n_deep++;
      end
      if (held == BufDepth) n_full++;
      if (ntake >= 2) n_multi++;
      if (stall_waiting && acc && !stalled[bank]) n_hol_accept++;

      // Takes: the model's head, or the request passing through, leaves.
      for (int k = 0; k < NumBanks; k++) begin
        if (!take[k]) continue;
        n_take++;
        if (held_k[k] > 0) begin
          take_stored(k, stall_waiting && !stalled[k], oldest_stalled, acc && bank == k, in_taken);
        end else if (acc && bank == k) begin
          n_pass++;
          if (in_data_op) n_pass_data++;
          if (stall_waiting && !stalled[k]) n_hol_overtake++;
        end else begin
          m = $sformatf("bank %0d took a request never accepted: ", k);
          fail(g, 1, {m, hdr_str(out_hdr[k])});
        end
      end

      // The accepted request is stored unless it passed through.
      if (acc) begin
        if (!(take[bank] && held_k[bank] == 0) && !in_taken) begin
          q[bank].push_back('{hdr: in_hdr, data: in_data, has_data: in_data_op, seq: seq});
          if (in_data_op) n_store_data++;
        end
        seq++;
        n_acc++;
        after_reset = 1'b0;
      end
      holding = in_valid && !in_ready;

      // Heads kept for check 5.
      for (int k = 0; k < NumBanks; k++) begin
        prev_valid[k] = out_valid[k] && !out_ready[k];
        prev_hdr[k] = out_hdr[k];
        prev_data[k] = out_data[k];
        prev_data_op[k] = HasData && op_has_data(out_hdr[k].op);
      end
    endtask

    // Bank k takes a stored request: it must be the oldest accepted for k, unchanged.
    // The request accepted in this cycle (in_offered) may only pass through an empty queue:
    // taken past waiting requests it is an order error, and it is not stored (in_taken).
    task automatic take_stored(int unsigned k, bit overtake, int unsigned oldest_stalled,
                               bit in_offered, output bit in_taken);
      automatic int found = -1;
      automatic rec_t e = q[k][0];
      automatic string m;
      in_taken = 1'b0;
      if (out_hdr[k] === e.hdr && (!e.has_data || out_data[k] === e.data)) begin
        if (overtake && e.seq > oldest_stalled) n_hol_overtake++;
        void'(q[k].pop_front());
        return;
      end
      for (int i = 0; i < q[k].size(); i++) begin
        if (found < 0 && out_hdr[k] === q[k][i].hdr) found = i;
      end
      if (found > 0) begin
        m = $sformatf("bank %0d: order: took #%0d ahead of #%0d", k, q[k][found].seq, e.seq);
        fail(g, 1, {m, " ", hdr_str(e.hdr)});
        q[k].delete(found);
      end else if (found == 0) begin
        fail(g, 1, $sformatf("bank %0d: data of #%0d changed (%s)", k, e.seq, hdr_str(e.hdr)));
        void'(q[k].pop_front());
      end else if (in_offered && out_hdr[k] === in_hdr) begin
        m = $sformatf("bank %0d: order: the request accepted in this cycle taken ahead of #%0d", k,
                      e.seq);
        fail(g, 1, {m, " ", hdr_str(e.hdr)});
        in_taken = 1'b1;
      end else begin
        m = $sformatf("bank %0d: took %s, expected #%0d", k, hdr_str(out_hdr[k]), e.seq);
        fail(g, 1, {m, " ", hdr_str(e.hdr)});
        void'(q[k].pop_front());
      end
    endtask

    function automatic void fail_end(int unsigned check, string msg);
      fail(g, check, msg, 1'b1);
    endfunction

    // End of the test: every accepted request was delivered, and the minimum of each event.
    task automatic report();
      automatic int unsigned left = stored();
      automatic int unsigned min_hol = 200;
      $display("voq %0d (banks %0d, buffer %0d, data %0d): %0d accepted, %0d taken", g, NumBanks,
               BufDepth, HasData, n_acc, n_take);
      $display("voq %0d: %0d passed through (%0d with data), %0d with data stored", g, n_pass,
               n_pass_data, n_store_data);
      $display("voq %0d: %0d resets (%0d with requests stored), %0d dropped, %0d %s", g, n_resets,
               n_busy_resets, n_dropped, n_post_reset, "offered right after reset");
      $display("voq %0d: head of line: %0d accepted and %0d delivered past a stalled bank", g,
               n_hol_accept, n_hol_overtake);
      $display("voq %0d: %0d cycles full (%0d refusals), %0d with a bank over half", g, n_full,
               n_full_refused, n_deep);
      $display("voq %0d: %0d cycles with several takes, %0d slot refusals with room, %0d %s", g,
               n_multi, n_slot_refused, n_stable, "heads held");
      if (left != 0) fail_end(1, $sformatf("%0d accepted requests never delivered", left));
      if (n_acc < 4000) fail_end(6, $sformatf("only %0d requests accepted", n_acc));
      if (n_busy_resets < 1) fail_end(6, "no reset in the middle of traffic");
      if (n_post_reset < 1) fail_end(6, "no request checked right after a reset");
      if (n_pass < 1000) fail_end(6, $sformatf("only %0d pass-throughs", n_pass));
      if (n_hol_accept < min_hol) fail_end(4, $sformatf("only %0d HOL acceptances", n_hol_accept));
      if (n_hol_overtake < min_hol) begin
        fail_end(4, $sformatf("only %0d deliveries past a stalled bank", n_hol_overtake));
      end
      if (n_full < 50) fail_end(6, $sformatf("buffer full in only %0d cycles", n_full));
      if (n_full_refused < 50) begin
        fail_end(6, $sformatf("only %0d refusals when full", n_full_refused));
      end
      if (n_deep < 200) fail_end(6, $sformatf("a bank over half in only %0d cycles", n_deep));
      if (n_multi < 100) fail_end(6, $sformatf("several takes in only %0d cycles", n_multi));
      if (HasData) begin
        if (n_slot_refused < 50) fail_end(6, $sformatf("only %0d slot refusals", n_slot_refused));
        if (n_pass_data < 100) fail_end(6, $sformatf("only %0d data pass-throughs", n_pass_data));
        if (n_store_data < 100) fail_end(6, $sformatf("only %0d data stored", n_store_data));
      end
      for (int c = 1; c <= NumChecks; c++) begin
        if (check_fails[g][c] != 0) begin
          $display("voq %0d: check %0d failed %0d times", g, c, check_fails[g][c]);
        end
      end
    endtask
  end

  initial begin
    int unsigned seed;
    int unsigned reset_at[NumResets];
    bit reset_due;
    int unsigned reset_wait;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    printed = 0;
    draining = 1'b0;
    reset_due = 1'b0;
    reset_wait = 0;
    for (int i = 0; i < NumResets; i++) begin
      reset_at[i] = $urandom_range((i + 1) * Cycles / (NumResets + 1) + 500,
                                   (i + 1) * Cycles / (NumResets + 1) - 500);
    end
    // A falling edge on rst_ni, so that flops with any initial value see the reset.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles + DrainCycles; cycle++) begin
      @(negedge clk);
      if (cycle == Cycles) draining = 1'b1;
      for (int i = 0; i < NumResets; i++) if (cycle == reset_at[i]) reset_due = 1'b1;
      // A reset in the middle of traffic: once every instance holds requests (or after a
      // while), asserted inside the cycle after its checks and released the same way.
      if (reset_due && (
          reset_wait++
          > 500 || (gen_dut[0].held_start > 0 && gen_dut[1].held_start > 0 &&
                    gen_dut[2].held_start > 0))) begin
        reset_due  = 1'b0;
        reset_wait = 0;
        #3 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        #2 rst_n = 1'b1;
      end
    end
    @(negedge clk);
    gen_dut[0].report();
    gen_dut[1].report();
    gen_dut[2].report();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog: the test has a fixed length; running past it means a hang in the testbench.
  initial begin
    #((64'(Cycles) + 64'(DrainCycles) + 1000) * 2 * HalfPeriod);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Cycles + DrainCycles + 1000);
  end

endmodule
