// Test scrub_progress of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in
// its module scope; it uses the body's state, requests and checks).
// The patrol scrubber's walk (doc/bank.rst, "Errors": one SCRUB step per interval for the next
// {set, way} of the bank, way by way, then set by set, wrapping around), seen through its error
// records only: clean lines are placed at chosen {set, way} positions (the first and the last
// set at both ends of the ways, and the set with each single set-index bit, at a way that
// changes with the bit), a single-bit data error is planted in each, and with no request to
// those lines:
// - one pass (Sets * Ways steps at the interval, with margin) finds and corrects every one of
//   them, each reported once, and the records arrive in walk order (increasing {set, way},
//   wrapping at most once, from wherever the walk stood);
// - errors planted again at the same positions are found by the following pass (the walk
//   wrapped around and went on).
task automatic t_scrub_progress();
  int unsigned interval;
  longint walk;
  int unsigned pos_set[$];
  int unsigned pos_way[$];
  line_t pos_line[$];
  logic [MaxWays-1:0] m;
  set_test("scrub_progress");
  interval = 2;
  walk = longint'(Sets * Ways) * (longint'(interval) + 16) + 2000;
  pos_set = '{0, 0, Sets - 1, Sets - 1};
  pos_way = '{0, Ways - 1, 0, Ways - 1};
  for (int unsigned k = 0; k < SetW; k++) begin
    if ((1 << k) == Sets - 1) continue;
    pos_set.push_back(1 << k);
    pos_way.push_back((k + 1) % Ways);
  end
  // Each line is refilled into its way through partition 1 limited to that way.
  m = csr.part_ways[1];
  foreach (pos_set[i]) begin
    line_t l;
    int unsigned wn;
    l = new_line(pos_set[i]);
    set_part_ways(1, WayOne << pos_way[i]);
    one(rd(l, 3'd1));
    find_way(l, wn);
    if (wn != pos_way[i]) begin
      fail($sformatf("line %h refilled into way %0d, expected %0d", l, wn, pos_way[i]));
    end
    pos_line.push_back(l);
  end
  set_part_ways(1, m);
  wait_quiet();
  for (int pass = 0; pass < 2; pass++) begin
    int unsigned found[$];
    longint t0;
    errq.delete();
    foreach (pos_set[i]) begin
      int unsigned b[$];
      pick_bits(1, WordBits, b);
      data_flip(pos_set[i], pos_way[i], $urandom_range(WordsPerLine - 1), b);
    end
    set_scrub(1'b1, interval);
    t0 = cycle;
    while (cycle - t0 < walk) begin
      @(posedge clk);
      if (errq.size() >= pos_set.size()) break;
    end
    set_scrub(1'b0, interval);
    wait_quiet();
    $display("scrub_progress: pass %0d: %0d records in %0d cycles for %0d planted errors", pass,
             errq.size(), cycle - t0, pos_set.size());
    // Every planted error found once, at its {set, way}, in walk order.
    foreach (errq[r]) begin
      int k;
      k = -1;
      foreach (pos_line[i])
      if (errq[r].line == pos_line[i] && 32'(errq[r].way) == pos_way[i]) k = i;
      if (errq[r].kind != AXL_ERR_DATA_CORR || k < 0) begin
        fail($sformatf(
             "pass %0d: unexpected record %s line %h way %0d",
             pass,
             errq[r].kind.name(),
             errq[r].line,
             errq[r].way
             ));
        continue;
      end
      found.push_back(pos_set[k] * Ways + pos_way[k]);
    end
    foreach (pos_line[i]) begin
      int n;
      n = 0;
      foreach (found[j]) if (found[j] == pos_set[i] * Ways + pos_way[i]) n++;
      if (n != 1) begin
        fail($sformatf(
             "pass %0d: the error at set %0d way %0d reported %0d times, expected once",
             pass,
             pos_set[i],
             pos_way[i],
             n
             ));
      end
    end
    begin
      int descents;
      descents = 0;
      for (int j = 1; j < found.size(); j++) if (found[j] < found[j-1]) descents++;
      if (descents > 1 || (descents == 1 && found[found.size()-1] >= found[0])) begin
        fail($sformatf("pass %0d: records not in walk order ({set, way} keys %p)", pass, found));
      end
    end
    errq.delete();
    foreach (pos_line[i]) begin
      check_data_stored(pos_set[i], pos_way[i], ref_mem.read(pos_line[i]), $sformatf(
                        "scrub correction in place, pass %0d", pass));
    end
  end
  expect_no_recs("after the scrub passes");
endtask
