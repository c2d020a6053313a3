// Counts and times of events at the ports of each bank, written by the passive bank monitor
// axl_bank_race_mon (one instance per bank, bound to axl_bank) and read by the performance-event
// test (pmu_events), which compares them with the performance counters. Static storage: the
// monitors are modules, the tests are classes of the testbench package, and this class is the
// one place both see. Only the bank's ports are read (request handshake, fill presented,
// write-back handshake), never its performance-event output, and for the wait-table stress
// test (wr_park) the bank's wait-table observation points (bank document, "Observation
// points": obs_park, obs_park_behind, obs_park_again, obs_hold).
//
// Cycles are rising edges of the core clock since time zero, as axl_tb_ctrl_if.cycle counts
// them. clear() sets every count to zero and every time to "none" (-1).
class axl_bank_evt_log;

  localparam int LogBanks = 4;

  // Requests accepted by the bank (req_valid_i and req_ready_o), all and from the prefetcher.
  static longint unsigned n_req[LogBanks];
  static longint unsigned n_pf_req[LogBanks];
  // Write-backs handed to the memory side (wb_valid_o and wb_ready_i).
  static longint unsigned n_wb[LogBanks];
  // Cycle of the last accepted request, and of the first cycle since clear() in which a fill
  // was presented to the bank (fill_valid_i).
  static longint last_req_cyc[LogBanks];
  static longint first_fill_cyc[LogBanks];
  // Wait table: requests parked in a new entry, those parked behind a parked request of their
  // line, replays parked again, and cycles in which a request that had to wait found no free
  // entry and held the request window (the table was full).
  static longint unsigned n_park[LogBanks];
  static longint unsigned n_park_behind[LogBanks];
  static longint unsigned n_park_again[LogBanks];
  static longint unsigned n_hold[LogBanks];

  static function void clear();
    for (int b = 0; b < LogBanks; b++) begin
      n_req[b] = 0;
      n_pf_req[b] = 0;
      n_wb[b] = 0;
      last_req_cyc[b] = -1;
      first_fill_cyc[b] = -1;
      n_park[b] = 0;
      n_park_behind[b] = 0;
      n_park_again[b] = 0;
      n_hold[b] = 0;
    end
  endfunction

  static function void req(int b, bit from_pf, longint cyc);
    n_req[b]++;
    if (from_pf) n_pf_req[b]++;
    last_req_cyc[b] = cyc;
  endfunction

  static function void wb(int b);
    n_wb[b]++;
  endfunction

  static function void fill(int b, longint cyc);
    if (first_fill_cyc[b] < 0) first_fill_cyc[b] = cyc;
  endfunction

  static function void wait_evt(int b, bit park, bit behind, bit again, bit hold);
    if (park) n_park[b]++;
    if (behind) n_park_behind[b]++;
    if (again) n_park_again[b]++;
    if (hold) n_hold[b]++;
  endfunction

  static function longint unsigned sum_pf_req();
    longint unsigned n;
    n = 0;
    for (int b = 0; b < LogBanks; b++) n += n_pf_req[b];
    return n;
  endfunction

  static function longint unsigned sum_wb();
    longint unsigned n;
    n = 0;
    for (int b = 0; b < LogBanks; b++) n += n_wb[b];
    return n;
  endfunction

endclass
