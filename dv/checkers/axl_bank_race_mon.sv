// Passive race and resource cover monitor of one bank, bound to axl_bank (see axl_bind.sv):
// coverage only, never a check. It follows the bank's ports and the ports of its MSHR file
// (u_mshr) and counts the exact events of the specification's races and the full-resource
// conditions, each a bin of cg_race:
// - victim_remiss (race 1): an MSHR allocation that waits for the write-back of its own line
//   (the bank's obs_wb_wait: the dirty victim is still in the write-back buffer);
// - victim_remiss_wb (race 1, the write-back handed over): a demand request (read, write or
//   atomic of a port) for line L accepted by the bank while a whole-line write-back of L that
//   is not a clean's (a dirty victim) has been handed to the memory side and not yet
//   acknowledged, so its entry is still in the write-back buffer and the request misses. Where
//   the memory side tracks as many write-backs as the bank has entries (the Controller: two
//   and two, memory-side manager document, "Write-back tracking entries"), a victim is nearly
//   always handed over at once, and this is the form of race 1 that occurs;
// - merge_fill (race 2): a write merged into MSHR e (u_mshr.mrg_wr_i, mrg_idx_i = e) while the
//   fill of e is arriving: from the cycle in which the fill of e is presented to the bank
//   (fill_valid_i, fill_i.mshr = e) up to its install (u_mshr.inst_release_i, inst_idx_i = e);
// - clean_wr_hit (race 3): a write to line L accepted by the bank while the write-back that a
//   maintenance clean of L handed to the memory side is not yet acknowledged (the clean keeps
//   the line valid, so that write is a write hit on a line whose clean is in flight). The
//   first write-back of L handed over within CleanWin cycles of the clean's acceptance counts
//   as the clean's (a clean that waits for a write-back entry, as with the Controller's two,
//   hands its write-back over long after its acceptance); a clean of a line that is not dirty
//   hands none over, and its entry expires after CleanWin cycles;
// - spm_drain_dirty (race 4): a dirty line pushed (obs_maint_wb) by a maintenance
//   clean-and-invalidate by set and way of way w (the walk of a scratchpad drain), where w
//   then enters the split in effect (csr_i.spm_ways). The registers document ("Scratchpad
//   drain (hardware)") makes a way enter spm_ways only once the drain command has completed,
//   so the drain's pushes are held per way and counted when the way's spm_ways bit rises
//   within DrainWin cycles of the bank's last SYNC (every drain command ends with one SYNC per
//   bank); a SYNC older than that discards them, so that a software way-mask command does not
//   count. Maintenance operations reach S5 in the order the bank accepted them, so each S5
//   maintenance strobe takes the oldest accepted set/way maintenance request;
// - wb_uncorr (race 5): an error record of kind AXL_ERR_WB_UNCORR (uncorrectable data found in a
//   dirty victim being written back);
// - mshr_full: a cycle with no free MSHR (mshr_free_o = 0) in which a request is offered.
// Write-back buffer full, target list full and parked requests have no observation point on
// the bank's ports; they are not counted here. Counts are printed at the end of the run as
// RACE EVENTS lines.
// For the performance-event test the monitor also records, in axl_tb_pkg::axl_bank_evt_log,
// the requests the bank accepts (all, and those of the prefetcher), the write-backs it hands to
// the memory side and the cycles of its last request and first fill (its ports only), and for
// the wait-table stress test (wr_park) the bank's wait-table observation points: park in a new
// entry, park behind a parked request of the line, replay parked again, hold of the window
// with the table full; the run's totals of these are printed as WAIT EVENTS lines.
module axl_bank_race_mon #(
    parameter int unsigned BankIdx = 0,  // bank index, for the printed counts
    parameter int unsigned NumWb   = 16  // write-back records of the bank (cfg_wb_out)
) (
    input logic                                          clk_i,           // bank clock
    input logic                                          rst_ni,          // bank reset
    // Request port of the bank
    input logic                                          req_valid_i,     // request
    input logic                                          req_ready_i,     // taken
    input axl_pkg::axl_req_t                             req_i,           // payload
    // Fill and write-back ports
    input logic                                          fill_valid_i,    // fill presented
    input logic                  [axl_pkg::MshrIdxW-1:0] fill_mshr_i,     // its MSHR
    input logic                                          wb_valid_i,      // write-back
    input logic                                          wb_ready_i,      // handed over
    input axl_pkg::axl_wb_req_t                          wb_i,            // its record
    input logic                                          wb_ack_valid_i,  // acknowledged
    input axl_pkg::axl_wb_ack_t                          wb_ack_i,        // its entry
    input logic                  [  axl_pkg::MshrIdxW:0] mshr_free_i,     // free MSHRs
    input logic                                          err_valid_i,     // error record
    input axl_pkg::axl_err_rec_t                         err_i,           // its payload
    input axl_pkg::axl_csr_t                             csr_i,           // spm_ways
    // MSHR file
    input logic                                          mrg_wr_i,        // write merge
    input logic                  [axl_pkg::MshrIdxW-1:0] mrg_idx_i,       // its entry
    input logic                                          inst_release_i,  // install
    input logic                  [axl_pkg::MshrIdxW-1:0] inst_idx_i,      // its entry
    // Observation points
    input logic                                          obs_wb_wait_i,   // race 1
    input logic                                          obs_maint_i,     // maint. at S5
    input logic                                          obs_maint_wb_i,  // pushed a line
    input logic                                          obs_park_i,      // new entry
    input logic                                          obs_behind_i,    // behind its line
    input logic                                          obs_again_i,     // replay parked
    input logic                                          obs_hold_i       // table full
);

  localparam longint unsigned CleanWin = 2048;
  // Cycles from a bank's SYNC to the drain's spm_ways change: the SYNC answer waits for the
  // write-backs in memory (DRAM latency), then the engine's completion, the register block and
  // the units' registered copies of csr_o.
  localparam longint unsigned DrainWin = 4096;
  localparam int unsigned MaxE = 1 << axl_pkg::MshrIdxW;
  // Only the op, source, set/way flag, way and line of a request matter here.
  localparam int unsigned MaxWbE = 1 << axl_pkg::WbIdxW;

  typedef logic [axl_pkg::LineAddrW-1:0] line_t;

  logic [MaxE-1:0] arriving;  // fill of entry e presented, not yet installed
  longint unsigned clean_at[line_t];  // cycle of the last accepted clean of each line
  line_t clean_wb_line[MaxWbE];  // line of a clean's write-back handed over, per entry
  logic [MaxWbE-1:0] clean_wb_pend;
  logic [axl_pkg::MaxWays-1:0] spm_last;  // spm_ways of the previous cycle
  int unsigned drain_open[axl_pkg::MaxWays];  // pushes of set/way cleans-and-invalidates per way
  int unsigned drain_closed[axl_pkg::MaxWays];  // the same, up to the bank's last SYNC
  longint unsigned sync_at;  // cycle of the bank's last accepted SYNC
  bit sync_seen;
  logic [axl_pkg::WayW-1:0] maint_way_q[$];  // ways of accepted set/way maintenance ops
  logic maint_cinv_q[$];  // and whether each is a clean-and-invalidate
  longint unsigned cyc;

  longint unsigned n_victim_remiss;
  longint unsigned n_merge_fill;
  longint unsigned n_clean_wr_hit;
  longint unsigned n_spm_drain_dirty;
  longint unsigned n_wb_uncorr;
  longint unsigned n_mshr_full;
  longint unsigned n_victim_remiss_wb;
  // Wait-table observation points (counts only, printed as WAIT EVENTS)
  longint unsigned n_park;
  longint unsigned n_park_behind;
  longint unsigned n_park_again;
  longint unsigned n_hold;
  line_t victim_wb_line[MaxWbE];  // line of a victim's write-back handed over, per entry
  logic [MaxWbE-1:0] victim_wb_pend;

  // One event per sample; the covergroup has one bin per race and resource event.
  typedef enum logic [2:0] {
    EvVictimRemiss = 3'd0,
    EvMergeFill = 3'd1,
    EvCleanWrHit = 3'd2,
    EvSpmDrainDirty = 3'd3,
    EvWbUncorr = 3'd4,
    EvMshrFull = 3'd5,
    EvVictimRemissWb = 3'd6
  } race_ev_e;

  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_race with function sample (race_ev_e e);
    cp_ev: coverpoint e {
      bins victim_remiss = {EvVictimRemiss};
      bins merge_fill = {EvMergeFill};
      bins clean_wr_hit = {EvCleanWrHit};
      bins spm_drain_dirty = {EvSpmDrainDirty};
      bins wb_uncorr = {EvWbUncorr};
      bins mshr_full = {EvMshrFull};
      bins victim_remiss_wb = {EvVictimRemissWb};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  cg_race cg = new();

  // The offset bits of the address are not part of the line.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t line_of(logic [axl_pkg::AddrW-1:0] a);
    return a[axl_pkg::AddrW-1:axl_pkg::OffW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic hit(race_ev_e e);
    cg.sample(e);
    case (e)
      EvVictimRemiss: n_victim_remiss++;
      EvMergeFill: n_merge_fill++;
      EvCleanWrHit: n_clean_wr_hit++;
      EvSpmDrainDirty: n_spm_drain_dirty++;
      EvWbUncorr: n_wb_uncorr++;
      EvVictimRemissWb: n_victim_remiss_wb++;
      default: n_mshr_full++;
    endcase
  endtask

  initial begin
    arriving = '0;
    clean_wb_pend = '0;
    spm_last = '0;
    foreach (drain_open[w]) drain_open[w] = 0;
    foreach (drain_closed[w]) drain_closed[w] = 0;
    sync_at = 0;
    sync_seen = 1'b0;
    cyc = 0;
    n_victim_remiss = 0;
    n_merge_fill = 0;
    n_clean_wr_hit = 0;
    n_spm_drain_dirty = 0;
    n_wb_uncorr = 0;
    n_mshr_full = 0;
    n_victim_remiss_wb = 0;
    victim_wb_pend = '0;
    n_park = 0;
    n_park_behind = 0;
    n_park_again = 0;
    n_hold = 0;
  end

  always @(posedge clk_i) begin
    cyc++;
    if (rst_ni !== 1'b1) begin
      arriving = '0;
      clean_wb_pend = '0;
      victim_wb_pend = '0;
      clean_at.delete();
      maint_way_q.delete();
      maint_cinv_q.delete();
      foreach (drain_open[w]) drain_open[w] = 0;
      foreach (drain_closed[w]) drain_closed[w] = 0;
      sync_seen = 1'b0;
    end else begin
      // Port events for the performance-event test
      if (req_valid_i === 1'b1 && req_ready_i === 1'b1) begin
        axl_tb_pkg::axl_bank_evt_log::req(int'(BankIdx), req_i.src == axl_pkg::AXL_SRC_PF,
                                          longint'(cyc));
      end
      if (wb_valid_i === 1'b1 && wb_ready_i === 1'b1)
        axl_tb_pkg::axl_bank_evt_log::wb(int'(BankIdx));
      if (fill_valid_i === 1'b1) axl_tb_pkg::axl_bank_evt_log::fill(int'(BankIdx), longint'(cyc));
      axl_tb_pkg::axl_bank_evt_log::wait_evt(int'(BankIdx), obs_park_i === 1'b1,
                                             obs_behind_i === 1'b1, obs_again_i === 1'b1,
                                             obs_hold_i === 1'b1);
      if (obs_park_i === 1'b1) n_park++;
      if (obs_behind_i === 1'b1) n_park_behind++;
      if (obs_again_i === 1'b1) n_park_again++;
      if (obs_hold_i === 1'b1) n_hold++;
      // Race 1
      if (obs_wb_wait_i === 1'b1) hit(EvVictimRemiss);
      // Race 2: the merge is checked against the fills presented before this edge and in it.
      if (fill_valid_i === 1'b1) arriving[fill_mshr_i] = 1'b1;
      if (mrg_wr_i === 1'b1 && arriving[mrg_idx_i]) hit(EvMergeFill);
      if (inst_release_i === 1'b1) arriving[inst_idx_i] = 1'b0;
      // Race 3
      if (req_valid_i === 1'b1 && req_ready_i === 1'b1) begin
        if (req_i.op == axl_pkg::AXL_OP_CLEAN && !req_i.setway) begin
          clean_at[line_of(req_i.addr)] = cyc;
        end
        if (req_i.src != axl_pkg::AXL_SRC_PF && req_i.src != axl_pkg::AXL_SRC_MAINT &&
            (req_i.op == axl_pkg::AXL_OP_READ || req_i.op == axl_pkg::AXL_OP_WRITE ||
             req_i.op == axl_pkg::AXL_OP_ATOMIC)) begin
          for (int w = 0; w < int'(NumWb); w++) begin
            if (victim_wb_pend[w] && victim_wb_line[w] == line_of(req_i.addr)) begin
              hit(EvVictimRemissWb);
              break;
            end
          end
        end
        if (req_i.op == axl_pkg::AXL_OP_WRITE) begin
          for (int w = 0; w < int'(NumWb); w++) begin
            if (clean_wb_pend[w] && clean_wb_line[w] == line_of(req_i.addr)) begin
              hit(EvCleanWrHit);
              break;
            end
          end
        end
        if (req_i.src == axl_pkg::AXL_SRC_MAINT && req_i.setway) begin
          maint_way_q.push_back(req_i.way);
          maint_cinv_q.push_back(req_i.op == axl_pkg::AXL_OP_CLEAN_INVAL);
        end
      end
      if (wb_ack_valid_i === 1'b1) begin
        clean_wb_pend[wb_ack_i.wb]  = 1'b0;
        victim_wb_pend[wb_ack_i.wb] = 1'b0;
      end
      if (wb_valid_i === 1'b1 && wb_ready_i === 1'b1) begin
        if (clean_at.exists(wb_i.line) && cyc - clean_at[wb_i.line] <= CleanWin) begin
          clean_wb_pend[wb_i.wb] = 1'b1;
          clean_wb_line[wb_i.wb] = wb_i.line;
          clean_at.delete(wb_i.line);
        end else if (&wb_i.strb) begin
          victim_wb_pend[wb_i.wb] = 1'b1;
          victim_wb_line[wb_i.wb] = wb_i.line;
        end
      end
      // Race 4: each maintenance operation answered at S5 is the oldest accepted one; only
      // set/way operations are queued, so an S5 strobe with an empty queue is another kind.
      if (obs_maint_i === 1'b1 && maint_way_q.size() > 0) begin
        logic [axl_pkg::WayW-1:0] w;
        logic cinv;
        w = maint_way_q.pop_front();
        cinv = maint_cinv_q.pop_front();
        if (obs_maint_wb_i === 1'b1 && cinv) drain_open[w]++;
      end
      // A SYNC closes the pushes before it; one older than DrainWin discards them.
      if (req_valid_i === 1'b1 && req_ready_i === 1'b1 && req_i.op == axl_pkg::AXL_OP_SYNC) begin
        if (sync_seen && cyc - sync_at > DrainWin) begin
          foreach (drain_closed[v]) drain_closed[v] = 0;
        end
        foreach (drain_open[v]) begin
          drain_closed[v] += drain_open[v];
          drain_open[v] = 0;
        end
        sync_at   = cyc;
        sync_seen = 1'b1;
      end
      for (int v = 0; v < axl_pkg::MaxWays; v++) begin
        if (csr_i.spm_ways[v] && !spm_last[v] && sync_seen && cyc - sync_at <= DrainWin) begin
          repeat (drain_closed[v]) hit(EvSpmDrainDirty);
          drain_closed[v] = 0;
        end
      end
      spm_last = csr_i.spm_ways;
      // Race 5
      if (err_valid_i === 1'b1 && err_i.kind == axl_pkg::AXL_ERR_WB_UNCORR) hit(EvWbUncorr);
      // No free MSHR while a request is offered
      if (mshr_free_i == '0 && req_valid_i === 1'b1) hit(EvMshrFull);
    end
  end

  final begin
    $display("RACE EVENTS bank %0d: victim_remiss %0d merge_fill %0d clean_wr_hit %0d", BankIdx,
             n_victim_remiss, n_merge_fill, n_clean_wr_hit);
    $display("RACE EVENTS bank %0d: spm_drain_dirty %0d wb_uncorr %0d mshr_full %0d", BankIdx,
             n_spm_drain_dirty, n_wb_uncorr, n_mshr_full);
    $display("RACE EVENTS bank %0d: victim_remiss_wb %0d", BankIdx, n_victim_remiss_wb);
    $display("WAIT EVENTS bank %0d: park %0d park_behind %0d park_again %0d hold %0d", BankIdx,
             n_park, n_park_behind, n_park_again, n_hold);
  end

endmodule
