// End-to-end scoreboard: checks every subordinate port's read data and every response code
// against the reference model (axl_ref_mem). It never checks hit or miss, and it never takes an
// expected value from the design or from the DRAM image the design wrote.
//
// Concurrency rule. A write is visible to every read whose AR handshake comes after the write's
// B. For accesses that overlap in flight the scoreboard accepts, byte by byte, exactly the
// values some coherence order of the writes to that byte allows: a read may return the settled
// content (when no write completed before it started and no earlier read saw a write) or the
// value of a write W that completed before it started or overlapped it (AW not after its last R
// beat), unless W is known to be coherence-ordered before a write that completed before the
// read started, or before a write whose value an earlier read (last R before this AR) returned.
// The known order (axl_sb_byte_hist) comes from the handshakes (B before AW; AW order of writes
// of one port and one ID) and from the values returned: when a read returns the value of write
// W, every write that completed before the read started, and every write an earlier read
// returned, is ordered before W. Ties of one cycle count as overlap. A read is checked once
// every write whose AW handshake is not after its completion has completed.
//
// Each R burst is matched to its AR by port and ID in AR order, and each B to its AW by port
// and ID in AW order, as the AXI same-ID rule requires (a B returned ahead of an older one of
// its ID is therefore checked against the older write's expected response). Time is the
// scoreboard's own count of core clock cycles, sampled after each falling edge.
//
// Atomics: an atomic that returns data is checked like a read of its operand bytes, then
// writes the value the reference model computes. It is one read-modify-write: when its old
// value is that of exactly one write P (or the settled content), P is ordered before it and it
// is ordered before every other write known to follow P, and no second atomic may return P's
// value for the same byte (two atomics that return one old value fail). An AtomicStore writes
// every value its legal old values allow (enumerated together up to MaxStoreCombos, else
// bounded byte by byte); the first read that returns one of them fixes it. Its legal old values
// include those reachable through the atomics not yet resolved whose AW is not after its B:
// atomics of different ports that overlap may be serialized in either order, so the store may
// follow any sequence of them (an atomic that returned data only where its returned value is
// the value before it; at most MaxConcAtomics of them per byte, more is a mismatch). A Compare
// whose compare value did not match is a read. An atomic is resolved once no write that may
// precede it is in flight; until then reads wait for it. Pending atomics are resolved in AW
// order, each at the first pass where its returned value is legal (atomics whose windows
// overlap may be performed in any order: one that returned another's value waits for it). A
// returned byte that another pending atomic which may precede the atomic (AW not after its B,
// not behind it on one port and ID) may have written names no write: it is checked as a read
// and orders nothing, since the value may be that atomic's rather than an earlier write's or
// the settled content's. The value an atomic that returned data writes is known from its
// return and operand; an AtomicStore may write any value its operation can leave on some byte.
//
// Exclusives follow the model of each port's monitor (axl_ref_excl): EXOKAY on a legal
// exclusive read; an exclusive write must fail when another write to its lines had its AW after
// the exclusive read's last R beat and its B before the exclusive write's AW; two exclusive
// writes to one line that both pass fail when both reservations were taken (last R) before
// either write's AW. A failed exclusive write changes nothing.
//
// Poison: an R beat overlapping a word the model holds poisoned must answer SLVERR (axl_ref_mem,
// "Poison"). Register-armed injections at places the model does not know (inj_armed): an R
// beat or an atomic answered SLVERR where the model expects OKAY is accepted only when every
// such answer so far can be explained at once: each answer names a word of its byte range as
// the poisoned one, and each word so named is tied to its own double-bit injection, armed before
// every answer that names the word, in the word's bank at the word's index. A beat that spans
// two words may have either poisoned, so the tie of an earlier answer is not final: when a new
// answer finds no free injection, the ties of all answers are searched again; an answer with no
// such explanation is a mismatch.
//
// Beat accounting: every R beat is checked. Each read's beat count on the bus (the monitor's
// r_count) must be ARLEN+1, each check must examine that many beats, and at the report the R
// handshakes counted on each port apart from the monitor (count_r_beat, from the environment)
// must equal the beats the scoreboard examined, plus the beats of transactions a reset dropped
// and those still in flight; a difference is a mismatch.
//
// Reset: every transaction in flight is discarded; the cache loses its dirty lines,
// so each byte may then hold any value written to it: the DRAM image is checked against those
// values, and the first read of a byte after the reset fixes which one it holds.
class axl_scoreboard;

  localparam int SbPorts = 4;
  localparam int NumIds = 64;
  localparam int MaxErrPrints = 20;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;
  // Joint old values of an AtomicStore enumerated at most (4 legal values for each of 8 bytes).
  localparam longint MaxStoreCombos = 65536;
  // Pending atomics that may precede one AtomicStore on one byte, enumerated in every serial
  // order (2^MaxConcAtomics states of 256 values).
  localparam int MaxConcAtomics = 10;

  axl_env_cfg cfg;
  axl_ref_mem ref_mem;
  virtual axl_tb_ctrl_if ctrl;
  mailbox #(axl_axi_txn) start_mbx[SbPorts];
  mailbox #(axl_axi_txn) done_mbx[SbPorts];

  // Transactions between address handshake and completion, per port and ID, in start order.
  axl_sb_op rd_q[SbPorts][NumIds][$];
  axl_sb_op wr_q[SbPorts][NumIds][$];
  axl_sb_op open_wr[$];  // every write in flight, for the oldest AW handshake
  axl_sb_op open_rd[$];  // every read in flight
  axl_sb_op pend_rd[$];  // completed reads waiting for overlapping writes
  axl_sb_op pend_at[$];  // completed atomics whose old value is not resolved yet
  axl_sb_byte_hist hist[bit [39:0]];  // bytes with writes whose order is still open

  // Exclusive writes that passed, for the rule that two of them cannot both pass on one line.
  typedef struct {
    int port;
    bit [33:0] lo;
    bit [33:0] hi;
    longint t_r;  // last R beat of the exclusive read that took the reservation
    longint t_aw;
    longint t_b;
  } excl_pass_t;
  localparam int MaxExclPassKept = 256;
  excl_pass_t excl_passed[$];

  // Writes of (port, ID) that the test sends with WLAST on a wrong beat (driver knob
  // wlast_beat): the front end answers them SLVERR and writes nothing (front end, "Decode of
  // the AW"; the monitors do not report WLAST, so the test names these IDs).
  bit wlast_fault_id[SbPorts][NumIds];
  // Double-bit injections armed by register (bank, 64-bit word index of the line, cycle of
  // arming), the SLVERR answers they explain (one entry per distinct byte range of 64-bit
  // words, with its bank and its earliest answer) and the current explanation: the word each
  // injection is tied to (see the header). A beat or atomic so answered is not checked for data
  // (an atomic so answered wrote nothing); data answered OKAY is checked as always.
  typedef struct {
    int unsigned bank;
    int unsigned word;
    longint t_arm;
    bit tied;
    bit [36:0] at;  // word address, once tied
  } inj_t;
  typedef struct {
    bit [36:0] lo;  // first and last 64-bit word address of the answer's bytes (one line)
    bit [36:0] hi;
    int unsigned bank;
    longint t_done;
  } inj_obs_t;
  inj_t inj_q[$];
  inj_obs_t inj_obs[$];
  int inj_word[bit [36:0]];  // tied words: index into inj_q of the injection of each
  int unsigned n_slverr_inj;  // SLVERR beats and atomics accepted through an injection

  // R beats: handshakes counted per port apart from the monitor (count_r_beat), beats the
  // checks examined, beats of transactions dropped by a reset; tally_on when the environment
  // counts (the selftest's second scoreboard has no bus).
  bit tally_on;
  int unsigned n_r_hs[SbPorts];
  int unsigned n_r_seen[SbPorts];
  int unsigned n_r_reset[SbPorts];
  int unsigned n_r_beats_resp;  // R beats whose response was checked, all ports

  // +sb_watch=<hex address>: every write, read and atomic that touches that byte is printed.
  bit watch_on;
  bit [39:0] watch_addr;

  bit in_reset;
  longint last_src;  // byte_ok: the write whose value the last recorded read returned
  int unsigned next_wid;  // serial numbers of writes, from 1
  longint now;
  longint last_fold;

  // Statistics and cover counts.
  int unsigned n_errors;
  int unsigned n_reads_checked;
  int unsigned n_read_beats_checked;
  longint unsigned n_bytes_checked;
  int unsigned n_writes_checked;
  int unsigned n_reads_overlap;  // reads with at least one byte of an overlapping write
  int unsigned n_bytes_ambiguous;  // bytes for which more than one value was legal
  int unsigned n_resp_err_reads;  // reads expected to carry a non-OKAY beat
  int unsigned n_resp_err_writes;  // writes expected to answer non-OKAY
  int unsigned n_dropped_reset;  // transactions discarded by a reset
  int unsigned n_resets;
  int unsigned n_reads_deferred;  // reads that waited for an overlapping write
  int unsigned n_store_bytewise;  // AtomicStores whose results were bounded byte by byte
  int unsigned n_store_reorder;  // AtomicStore bytes that may follow a pending atomic
  int unsigned n_atomics_checked;
  int unsigned n_excl_reads;  // exclusive reads checked
  int unsigned n_excl_pass;  // exclusive writes answered EXOKAY
  int unsigned n_excl_fail;  // exclusive writes answered OKAY
  int unsigned n_order_edges;  // coherence-order facts derived from returned values
  int unsigned n_amo_strict;  // atomic bytes whose old value named exactly one write
  int unsigned n_amo_pend_src;  // atomic bytes another pending atomic may have written
  int unsigned n_poison_beats;  // R beats expected SLVERR for a poisoned word

  function new(axl_env_cfg env_cfg, axl_ref_mem model);
    cfg = env_cfg;
    ref_mem = model;
    ctrl = cfg.ctrl_vif;
    in_reset = 1'b0;
    next_wid = 1;
    watch_on = $value$plusargs("sb_watch=%h", watch_addr) != 0;
    n_slverr_inj = 0;
    tally_on = 1'b0;
    n_r_beats_resp = 0;
    foreach (n_r_hs[p]) begin
      n_r_hs[p] = 0;
      n_r_seen[p] = 0;
      n_r_reset[p] = 0;
    end
    foreach (wlast_fault_id[p, i]) wlast_fault_id[p][i] = 1'b0;
    now = 0;
    last_fold = 0;
    n_errors = 0;
    n_reads_checked = 0;
    n_read_beats_checked = 0;
    n_bytes_checked = 0;
    n_writes_checked = 0;
    n_reads_overlap = 0;
    n_bytes_ambiguous = 0;
    n_resp_err_reads = 0;
    n_resp_err_writes = 0;
    n_dropped_reset = 0;
    n_resets = 0;
    n_reads_deferred = 0;
    n_store_bytewise = 0;
    n_store_reorder = 0;
    n_atomics_checked = 0;
    n_excl_reads = 0;
    n_excl_pass = 0;
    n_excl_fail = 0;
    n_order_edges = 0;
    n_amo_strict = 0;
    n_amo_pend_src = 0;
    n_poison_beats = 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Main loop
  // ------------------------------------------------------------------------------------------
  task run();
    axl_axi_txn t;
    forever begin
      @(negedge ctrl.clk);
      now = ctrl.cycle;
      if (ctrl.rst_n !== 1'b1) begin
        if (!in_reset) enter_reset();
        drain_mailboxes();
        continue;
      end
      if (in_reset) leave_reset();
      for (int p = 0; p < cfg.num_ports; p++) begin
        while (start_mbx[p].try_get(t) != 0) handle_start(p, t);
      end
      for (int p = 0; p < cfg.num_ports; p++) begin
        while (done_mbx[p].try_get(t) != 0) handle_done(p, t);
      end
      // Reads that completed before an atomic started are checked first: their values
      // constrain the atomic's old value.
      process_pending();
      process_atomics();
      process_pending();
      if (now - last_fold >= 64) begin
        fold();
        last_fold = now;
      end
    end
  endtask

  function void error(string msg);
    n_errors++;
    if (n_errors <= MaxErrPrints) begin
      $display("[%0t] SCOREBOARD MISMATCH (cycle %0d): %s", $time, now, msg);
    end else if (n_errors == MaxErrPrints + 1) begin
      $display("[%0t] SCOREBOARD: further mismatches not printed", $time);
    end
  endfunction

  // No transaction in flight and no read waiting for its check.
  function bit idle();
    return open_wr.size() == 0 && open_rd.size() == 0 && pend_rd.size() == 0 && pend_at.size() == 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Address handshakes and completions
  // ------------------------------------------------------------------------------------------
  function void handle_start(int p, axl_axi_txn t);
    axl_sb_op op;
    if (t.kind == AXL_TXN_READ) begin
      op = new(p, 1'b0, t, now);
      rd_q[p][t.id].push_back(op);
      open_rd.push_back(op);
    end else begin
      op = new(p, 1'b1, t, now);
      op.wid = next_wid++;
      wr_q[p][t.id].push_back(op);
      open_wr.push_back(op);
    end
  endfunction

  function void remove_open(ref axl_sb_op q[$], axl_sb_op op);
    foreach (q[i]) begin
      if (q[i] == op) begin
        q.delete(i);
        return;
      end
    end
  endfunction

  function void handle_done(int p, axl_axi_txn t);
    axl_sb_op op;
    if (t.kind == AXL_TXN_READ) begin
      if (rd_q[p][t.id].size() == 0) begin
        error($sformatf("port %0d: R burst of ID %0d without an outstanding AR", p, t.id));
        return;
      end
      op = rd_q[p][t.id].pop_front();
      remove_open(open_rd, op);
      op.done_txn = t;
      op.t_done   = now;
      // The reservation is taken while the exclusive read is in flight.
      if (op.start_txn.lock) begin
        ref_mem.excl[p].excl_read(t.id, op.start_txn.addr, op.start_txn.len, op.start_txn.size,
                                  op.t_start, op.t_done);
      end
      pend_rd.push_back(op);
    end else begin
      if (wr_q[p][t.id].size() == 0) begin
        error($sformatf("port %0d: B of ID %0d without an outstanding AW", p, t.id));
        return;
      end
      op = wr_q[p][t.id].pop_front();
      remove_open(open_wr, op);
      op.done_txn = t;
      op.t_done   = now;
      complete_write(op);
    end
  endfunction

  // Oldest AW handshake among the writes in flight and the atomics not yet resolved.
  function longint oldest_open_aw();
    longint m;
    m = oldest_inflight_aw();
    foreach (pend_at[i]) if (pend_at[i].t_start < m) m = pend_at[i].t_start;
    return m;
  endfunction

  // Oldest AW handshake among the writes in flight.
  function longint oldest_inflight_aw();
    longint m;
    m = Never;
    foreach (open_wr[i]) if (open_wr[i].t_start < m) m = open_wr[i].t_start;
    return m;
  endfunction

  // Oldest AR handshake among reads not yet checked, and oldest AW handshake among atomics
  // not yet resolved (an atomic reads its old value); `now` when there is none.
  function longint oldest_open_ar();
    longint m;
    m = now;
    foreach (open_rd[i]) if (open_rd[i].t_start < m) m = open_rd[i].t_start;
    foreach (pend_rd[i]) if (pend_rd[i].t_start < m) m = pend_rd[i].t_start;
    foreach (pend_at[i]) if (pend_at[i].t_start < m) m = pend_at[i].t_start;
    foreach (open_wr[i]) begin
      if (open_wr[i].start_txn.atop != 6'd0 && open_wr[i].t_start < m) m = open_wr[i].t_start;
    end
    return m;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Writes
  // ------------------------------------------------------------------------------------------
  function void complete_write(axl_sb_op op);
    axl_axi_txn s;
    axl_axi_txn d;
    bit [1:0] exp;
    bit [15:0] lanes;
    bit [39:0] a;
    int unsigned bus;
    int wcount[bit [36:0]];  // bytes written per 64-bit word
    s   = op.start_txn;
    d   = op.done_txn;
    bus = cfg.port_bytes();
    n_writes_checked++;
    if (s.kind == AXL_TXN_ATOMIC || s.atop != 6'd0) begin
      complete_atomic(op);
      return;
    end
    exp = ref_mem.write_resp(s.addr, s.len, s.size, s.burst, bus);
    if (wlast_fault_id[op.port][s.id]) exp = 2'b10;
    if (watch_on && burst_touches(s, watch_addr)) begin
      $display("[%0t] SB WATCH %h: write %0d port %0d %s (AW %0d, B %0d) BRESP %0d", $time,
               watch_addr, op.wid, op.port, s.sprint(), op.t_start, op.t_done, d.bresp);
    end
    if (exp != 2'b00) n_resp_err_writes++;
    if (s.lock && exp == 2'b00) begin
      if (!excl_write_passed(op)) return;  // a failed exclusive write changes nothing
    end else if (2'(d.bresp) !== exp) begin
      error($sformatf("port %0d: %s: BRESP %0d, expected %0d", op.port, s.sprint(), d.bresp, exp));
    end
    // Write data of an illegal burst is dropped. DECERR is decoded per line (a burst may span
    // scratchpad slots when a slot is smaller than 4 KiB): the lines of slots beyond the
    // scratchpad ways are not written, the burst's other lines are.
    if (exp != 2'b00 && exp != 2'b11) return;
    observe_write(op);
    if (d.wdata.size() != int'(s.len) + 1 || d.wstrb.size() != int'(s.len) + 1) begin
      error($sformatf(
            "port %0d: %s: %0d W beats observed, AWLEN+1 = %0d",
            op.port,
            s.sprint(),
            d.wdata.size(),
            int'(s.len) + 1
            ));
      return;
    end
    for (int unsigned i = 0; i <= s.len; i++) begin
      lanes = axl_ref_axi::beat_lanes(s.addr, s.len, s.size, s.burst, i, bus);
      for (int unsigned l = 0; l < bus; l++) begin
        if (lanes[l] && d.wstrb[i][l] === 1'b1) begin
          a = axl_ref_axi::lane_addr(s.addr, s.len, s.size, s.burst, i, l, bus);
          if (ref_mem.map.spm_decerr(a)) continue;
          add_hist(a, d.wdata[i][8*l+:8], op, -1);
          if (!wcount.exists(a[39:3])) wcount[a[39:3]] = 0;
          wcount[a[39:3]]++;
        end
      end
    end
    // A burst that wrote all eight bytes of a poisoned word replaces it.
    foreach (wcount[w])
    if (wcount[w] >= 8) ref_mem.word_overwritten({w, 3'd0}, op.t_start, op.t_done);
  endfunction

  // Whether the burst of `s` carries byte `a` (the watch of +sb_watch).
  function bit burst_touches(axl_axi_txn s, bit [39:0] a);
    bit [15:0] lanes;
    int unsigned bus;
    bus = cfg.port_bytes();
    for (int unsigned i = 0; i <= s.len; i++) begin
      lanes = axl_ref_axi::beat_lanes(s.addr, s.len, s.size, s.burst, i, bus);
      for (int unsigned l = 0; l < bus; l++) begin
        if (!lanes[l]) continue;
        if (axl_ref_axi::lane_addr(s.addr, s.len, s.size, s.burst, i, l, bus) == a) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // First and last line a write burst touches.
  function void burst_lines(axl_axi_txn s, output bit [33:0] lo, output bit [33:0] hi);
    bit [33:0] l;
    lo = '1;
    hi = '0;
    for (int unsigned i = 0; i <= s.len; i++) begin
      l = axl_ref_axi::line_of(axl_ref_axi::beat_addr(s.addr, s.len, s.size, s.burst, i));
      if (l < lo) lo = l;
      if (l > hi) hi = l;
    end
  endfunction

  // A write that changed memory is an observation for every port's exclusive monitor.
  function void observe_write(axl_sb_op op);
    bit [33:0] lo;
    bit [33:0] hi;
    burst_lines(op.start_txn, lo, hi);
    axl_ref_excl::observe_write(lo, hi, op.t_start, op.t_done);
  endfunction

  // Whether a write in flight, or an atomic not yet resolved, touches lines [lo, hi].
  function bit open_write_touches(bit [33:0] lo, bit [33:0] hi);
    bit [33:0] l0;
    bit [33:0] l1;
    foreach (open_wr[i]) begin
      burst_lines(open_wr[i].start_txn, l0, l1);
      if (!(l1 < lo || l0 > hi)) return 1'b1;
    end
    foreach (pend_at[i]) begin
      burst_lines(pend_at[i].start_txn, l0, l1);
      if (!(l1 < lo || l0 > hi)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Exclusive write of a legal burst: checks BRESP against the outcomes the port's monitor
  // model allows; returns 1 when the write passed (its data is written).
  function bit excl_write_passed(axl_sb_op op);
    axl_axi_txn s;
    axl_axi_txn d;
    axl_ref_excl::excl_outcome_e o;
    bit [33:0] lo;
    bit [33:0] hi;
    s = op.start_txn;
    d = op.done_txn;
    axl_ref_excl::resv_lines(s.addr, s.len, s.size, lo, hi);
    o = ref_mem.excl[op.port].excl_write(s.id, s.addr, s.len, s.size, op.t_start, op.t_done,
                                         open_write_touches(lo, hi));
    if (d.bresp == axl_pkg::AXL_RESP_EXOKAY) begin
      n_excl_pass++;
      if (o == axl_ref_excl::EXCL_MUST_FAIL) begin
        error($sformatf(
              "port %0d: %s (AW %0d, B %0d): exclusive write passed (EXOKAY), expected to fail; %s",
              op.port,
              s.sprint(),
              op.t_start,
              op.t_done,
              excl_state(
                  op.port, s.id, lo, hi
              )
              ));
      end
      check_excl_pair(op, lo, hi, ref_mem.excl[op.port].resv_t_r(s.id));
      ref_mem.excl[op.port].consume(s.id);
      return 1'b1;
    end
    if (d.bresp == axl_pkg::AXL_RESP_OKAY) begin
      n_excl_fail++;
      if (o == axl_ref_excl::EXCL_MUST_PASS) begin
        error($sformatf(
              "port %0d: %s (AW %0d, B %0d): exclusive write failed (OKAY), expected to pass; %s",
              op.port,
              s.sprint(),
              op.t_start,
              op.t_done,
              excl_state(
                  op.port, s.id, lo, hi
              )
              ));
      end
      return 1'b0;
    end
    error($sformatf(
          "port %0d: %s: exclusive write answered %0d, expected OKAY or EXOKAY",
          op.port,
          s.sprint(),
          d.bresp
          ));
    return 1'b0;
  endfunction

  // Two exclusive writes to one line cannot both pass when both reservations were taken (the
  // exclusive read's last R beat) before either write's AW: the one ordered first clears the
  // other's reservation. `t_r`: last R of this write's reservation (-1: none).
  function void check_excl_pair(axl_sb_op op, bit [33:0] lo, bit [33:0] hi, longint t_r);
    excl_pass_t e;
    longint aw_min;
    if (t_r >= 0) begin
      foreach (excl_passed[i]) begin
        if (excl_passed[i].hi < lo || excl_passed[i].lo > hi) continue;
        aw_min = (excl_passed[i].t_aw < op.t_start) ? excl_passed[i].t_aw : op.t_start;
        if (excl_passed[i].t_r < aw_min && t_r < aw_min) begin
          error($sformatf(
                {
                  "port %0d: %s (AW %0d, B %0d, reservation %0d): exclusive write passed, and so ",
                  "did the one of port %0d (AW %0d, B %0d, reservation %0d) to the same line; ",
                  "both reservations were taken before either write"
                },
                op.port,
                op.start_txn.sprint(),
                op.t_start,
                op.t_done,
                t_r,
                excl_passed[i].port,
                excl_passed[i].t_aw,
                excl_passed[i].t_b,
                excl_passed[i].t_r
                ));
        end
      end
    end
    e.port = op.port;
    e.lo   = lo;
    e.hi   = hi;
    e.t_r  = t_r;
    e.t_aw = op.t_start;
    e.t_b  = op.t_done;
    excl_passed.push_back(e);
    if (excl_passed.size() > MaxExclPassKept) void'(excl_passed.pop_front());
  endfunction

  // The reservation of `id` in the model of port `p` and the observed writes of lines [lo, hi],
  // for the mismatch message.
  function string excl_state(int p, bit [5:0] id, bit [33:0] lo, bit [33:0] hi);
    string m;
    m = "no reservation";
    foreach (ref_mem.excl[p].resv[i]) begin
      if (ref_mem.excl[p].resv[i].id == id) begin
        m = $sformatf(
            "reservation %h len %0d size %0d (AR %0d, last R %0d%s)",
            ref_mem.excl[p].resv[i].addr,
            ref_mem.excl[p].resv[i].len,
            ref_mem.excl[p].resv[i].size,
            ref_mem.excl[p].resv[i].t_ar,
            ref_mem.excl[p].resv[i].t_r,
            ref_mem.excl[p].resv[i].displaced ? ", displaced" : ""
        );
      end
    end
    m = {m, "; writes of its lines:"};
    foreach (axl_ref_excl::obs[i]) begin
      if (axl_ref_excl::obs[i].hi < lo || axl_ref_excl::obs[i].lo > hi) continue;
      m = {m, $sformatf(" (AW %0d, B %0d)", axl_ref_excl::obs[i].t_aw, axl_ref_excl::obs[i].t_b)};
    end
    return m;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Atomics
  // ------------------------------------------------------------------------------------------
  // Responses of an atomic at its completion; an accepted one waits in pend_at.
  function void complete_atomic(axl_sb_op op);
    axl_axi_txn s;
    axl_axi_txn d;
    bit [1:0] exp;
    int unsigned n;
    int pst;
    s   = op.start_txn;
    d   = op.done_txn;
    exp = ref_mem.atomic_resp(s.atop, s.addr, s.len, s.size, s.burst, s.lock, cfg.port_bytes());
    // An atomic whose operand word is poisoned answers SLVERR and writes nothing.
    if (exp == 2'b00) begin
      n   = axl_ref_amo::operand_bytes(s.atop, s.size, s.len);
      pst = ref_mem.poison_range(s.addr, s.addr + 40'(n) - 40'd1, op.t_start, op.t_done);
      if (pst == 1 || (pst == 2 && 2'(d.bresp) === 2'b10)) exp = 2'b10;
      if (exp == 2'b00 && 2'(d.bresp) === 2'b10 && inj_explains(
              s.addr, s.addr + 40'(n) - 40'd1, op.t_done
          )) begin
        exp = 2'b10;
        n_slverr_inj++;
      end
    end
    n_atomics_checked++;
    if (exp != 2'b00) n_resp_err_writes++;
    if (2'(d.bresp) !== exp) begin
      error($sformatf(
            "port %0d: %s (%s): BRESP %0d, expected %0d",
            op.port,
            s.sprint(),
            axl_ref_amo::name(
                s.atop
            ),
            d.bresp,
            exp
            ));
    end
    if (axl_ref_amo::has_rdata(s.atop)) begin
      if (d.rresp.size() != int'(s.r_beats()) || d.r_count != s.r_beats()) begin
        error($sformatf(
              "port %0d: %s: %0d R beats on the bus (%0d recorded), expected %0d",
              op.port,
              s.sprint(),
              d.r_count,
              d.rresp.size(),
              s.r_beats()
              ));
        n_r_seen[op.port] += d.r_count;
        return;
      end
      foreach (d.rresp[i]) begin
        n_r_seen[op.port]++;
        n_r_beats_resp++;
        if (2'(d.rresp[i]) !== exp) begin
          error($sformatf(
                "port %0d: %s (%s): R beat %0d RRESP %0d, expected %0d",
                op.port,
                s.sprint(),
                axl_ref_amo::name(
                    s.atop
                ),
                i,
                d.rresp[i],
                exp
                ));
        end
      end
    end
    if (exp != 2'b00) return;  // nothing written
    if (d.wdata.size() != int'(s.len) + 1) begin
      error($sformatf("port %0d: %s: %0d W beats for an atomic", op.port, s.sprint(), d.wdata.size()
            ));
      return;
    end
    pend_at_insert(op);
    // An accepted atomic writes its location, except a Compare whose compare value does not
    // match, which is known only once its old value is resolved.
    if (!axl_ref_amo::is_compare(s.atop)) observe_write(op);
  endfunction

  // Adds `op` to the pending atomics, which are kept in AW order (serial number of the write).
  function void pend_at_insert(axl_sb_op op);
    int k;
    k = pend_at.size();
    while (k > 0 && pend_at[k-1].wid > op.wid) k--;
    pend_at.insert(k, op);
  endfunction

  // Whether a pending atomic other than `op` that may be performed before it may have written
  // value `v` to byte `a` (see the header): its AW is not after op's B, and it is not behind op
  // in the AW order of one port and ID.
  function bit pend_may_write(axl_sb_op op, bit [39:0] a, bit [7:0] v);
    axl_axi_txn t;
    int unsigned n;
    int unsigned k;
    bit [63:0] opnd;
    bit [63:0] cmp;
    bit [63:0] old;
    bit [63:0] nv;
    bit [255:0] out;
    foreach (pend_at[i]) begin
      if (pend_at[i] == op || pend_at[i].t_start > op.t_done) continue;
      if (pend_at[i].port == op.port && pend_at[i].id == op.id && pend_at[i].wid > op.wid) continue;
      t = pend_at[i].start_txn;
      amo_operands(pend_at[i], n, opnd, cmp);
      if (a < t.addr || a >= t.addr + 40'(n)) continue;
      k = int'(a - t.addr);
      if (axl_ref_amo::has_rdata(t.atop)) begin
        old = axl_ref_amo::returned(t.addr, n, pend_at[i].done_txn.rdata[0], cfg.port_bytes());
        if (axl_ref_amo::is_compare(t.atop) && old != (cmp & axl_ref_amo::size_mask(n))) continue;
        nv = axl_ref_amo::apply(t.atop, n, old, opnd, cmp);
        if (nv[8*k+:8] == v) return 1'b1;
      end else begin
        out = '0;
        for (int c = 0; c < 256; c++) store_byte_step(t.atop, k, n, opnd[8*k+:8], 8'(c), out);
        if (out[v]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Whether two pending atomics overlap in time.
  function bit atomics_overlap(axl_sb_op a, axl_sb_op b);
    return a != b && a.t_start <= b.t_done && b.t_start <= a.t_done;
  endfunction

  // Resolves the pending atomics whose preceding writes have all completed, in AW order, an
  // atomic whose returned value is not (yet) legal after those that overlap it in time.
  function void process_atomics();
    longint inflight_min;
    bit progress;
    bit others;
    inflight_min = oldest_inflight_aw();
    do begin
      progress = 1'b0;
      for (int i = 0; i < pend_at.size(); i++) begin
        if (pend_at[i].t_done >= inflight_min) continue;
        if (resolve_atomic(pend_at[i], 1'b0)) begin
          pend_at.delete(i);
          progress = 1'b1;
          break;
        end
      end
    end while (progress);
    // A ready atomic that no other pending atomic overlaps cannot become legal any more.
    for (int i = 0; i < pend_at.size(); i++) begin
      if (pend_at[i].t_done >= inflight_min) continue;
      others = 1'b0;
      foreach (pend_at[j]) if (atomics_overlap(pend_at[i], pend_at[j])) others = 1'b1;
      // Overlapping atomics that all failed against each other while none is blocked: the
      // oldest is a mismatch.
      if (!others || (i == 0 && all_atomics_ready(inflight_min))) begin
        void'(resolve_atomic(pend_at[i], 1'b1));
        pend_at.delete(i);
        i--;
      end
    end
  endfunction

  function bit all_atomics_ready(longint inflight_min);
    foreach (pend_at[i]) if (pend_at[i].t_done >= inflight_min) return 1'b0;
    return 1'b1;
  endfunction

  // Legal values of byte `a` for an access between t_ar and t_rd (the rule of byte_ok).
  function void byte_legal_values(bit [39:0] a, longint t_ar, longint t_rd, ref bit [7:0] q[$]);
    int c[$];
    bit seen[bit [7:0]];
    bit [7:0] sv[$];
    q.delete();
    if (!hist.exists(a)) begin
      ref_mem.settled_values(a, q);
      return;
    end
    candidates(a, t_ar, t_rd, c);
    foreach (c[k]) begin
      if (c[k] < 0) begin
        ref_mem.settled_values(a, sv);
        foreach (sv[j]) seen[sv[j]] = 1'b1;
      end else begin
        seen[hist[a].val[c[k]]] = 1'b1;
      end
    end
    foreach (seen[v]) q.push_back(v);
  endfunction

  // Checks the old value of an atomic and records the value it writes. With `last_try` an
  // illegal old value is a mismatch; without it the atomic stays pending (returns 0).
  function bit resolve_atomic(axl_sb_op op, bit last_try);
    axl_axi_txn s;
    axl_axi_txn d;
    int unsigned n;
    int unsigned bus;
    bit [63:0] opnd;
    bit [63:0] cmp;
    bit [63:0] old;
    bit [63:0] nv;
    bit [39:0] a;
    bit [33:0] lo;
    bit [33:0] hi;
    bit unused_ovl;
    bit unused_amb;
    bit ok;
    bit cmp_fail;
    bit strict;
    bit pend_src;
    int unsigned lane;
    bit [7:0] q[$];
    bit [7:0] cval[8][256];
    int csz[8];
    longint combos;
    longint r;
    bit newv[8][256];
    s   = op.start_txn;
    d   = op.done_txn;
    bus = cfg.port_bytes();
    n   = axl_ref_amo::operand_bytes(s.atop, s.size, s.len);
    if (s.len == 8'd1) begin
      axl_ref_amo::operands2(s.addr, n, d.wdata[0], d.wdata[1], bus, opnd, cmp);
    end else begin
      axl_ref_amo::operands(s.atop, s.addr, s.size, d.wdata[0], bus, opnd, cmp);
    end
    if (axl_ref_amo::has_rdata(s.atop)) begin
      old = axl_ref_amo::returned(s.addr, n, d.rdata[0], bus);
      ok  = 1'b1;
      for (int unsigned i = 0; i < n; i++) begin
        a = s.addr + 40'(i);
        lane = int'(a % 40'(bus));
        if ($isunknown(
                d.rdata[0][8*lane+:8]
            ) || !byte_ok(
                a, old[8*i+:8], op.t_start, op.t_done, unused_ovl, unused_amb, 1'b0
            )) begin
          ok = 1'b0;
        end
      end
      if (!ok && !last_try) return 1'b0;
      if (!ok) begin
        error($sformatf(
              "port %0d: %s (%s, AW %0d, done %0d): returned %h, legal bytes from %h: %s",
              op.port,
              s.sprint(),
              axl_ref_amo::name(
                  s.atop
              ),
              op.t_start,
              op.t_done,
              old,
              s.addr,
              byte_candidates(
                  s.addr
              )
              ));
      end
      nv = axl_ref_amo::apply(s.atop, n, old, opnd, cmp);
      // A Compare whose compare value did not match wrote nothing: it is a read of its bytes.
      // Whether a monitor treats it as a write the AMBA rules leave open, so it is recorded as
      // one that may have come at any time up to its completion (an exclusive write may pass
      // or fail across it, never must fail because of it).
      cmp_fail = axl_ref_amo::is_compare(s.atop) && old != (cmp & axl_ref_amo::size_mask(n));
      strict = 1'b1;
      for (int unsigned i = 0; i < n; i++) begin
        a = s.addr + 40'(i);
        pend_src = pend_may_write(op, a, old[8*i+:8]);
        if (pend_src) n_amo_pend_src++;
        if (!amo_commit_byte(a, old[8*i+:8], nv[8*i+:8], op, !cmp_fail, pend_src)) strict = 1'b0;
      end
      if (!strict && ok) begin
        error($sformatf(
              {
                "port %0d: %s (%s, AW %0d, done %0d): returned %h, which no serial order of the ",
                "atomics and writes of its bytes allows: %s"
              },
              op.port,
              s.sprint(),
              axl_ref_amo::name(
                  s.atop
              ),
              op.t_start,
              op.t_done,
              old,
              byte_candidates(
                  s.addr
              )
              ));
      end
      if (axl_ref_amo::is_compare(s.atop)) begin
        if (!cmp_fail) begin
          observe_write(op);
        end else begin
          burst_lines(s, lo, hi);
          axl_ref_excl::observe_write(lo, hi, -1, op.t_done);
        end
      end
      return 1'b1;
    end
    // AtomicStore: the value written follows from every legal old value, including the results
    // of the atomics not yet resolved that it may follow.
    combos = 1;
    for (int unsigned i = 0; i < n; i++) begin
      store_old_values(op, s.addr + 40'(i), q);
      csz[i] = q.size();
      foreach (q[j]) cval[i][j] = q[j];
      combos *= longint'(q.size());
    end
    for (int unsigned i = 0; i < 8; i++) begin
      for (int v = 0; v < 256; v++) newv[i][v] = 1'b0;
    end
    if (combos > MaxStoreCombos) begin
      n_store_bytewise++;
      store_bytewise(s.atop, n, opnd, cval, csz, newv);
    end else begin
      for (longint c = 0; c < combos; c++) begin
        r   = c;
        old = '0;
        for (int unsigned i = 0; i < n; i++) begin
          old[8*i+:8] = cval[i][int'(r%longint'(csz[i]))];
          r = r / longint'(csz[i]);
        end
        nv = axl_ref_amo::apply(s.atop, n, old, opnd, cmp);
        for (int unsigned i = 0; i < n; i++) newv[i][nv[8*i+:8]] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < n; i++) begin
      for (int v = 0; v < 256; v++) if (newv[i][v]) add_hist(s.addr + 40'(i), 8'(v), op, -1);
    end
    return 1'b1;
  endfunction

  // Operand size, operand and compare value of atomic `op`.
  function void amo_operands(axl_sb_op op, output int unsigned n, output bit [63:0] opnd,
                             output bit [63:0] cmp);
    axl_axi_txn s;
    s = op.start_txn;
    n = axl_ref_amo::operand_bytes(s.atop, s.size, s.len);
    if (s.len == 8'd1) begin
      axl_ref_amo::operands2(s.addr, n, op.done_txn.wdata[0], op.done_txn.wdata[1],
                             cfg.port_bytes(), opnd, cmp);
    end else begin
      axl_ref_amo::operands(s.atop, s.addr, s.size, op.done_txn.wdata[0], cfg.port_bytes(), opnd,
                            cmp);
    end
  endfunction

  // Legal old values of byte `a` for AtomicStore `op`. The byte's completed writes give the
  // values of byte_legal_values. The atomics still pending (not resolved) whose AW handshake is
  // not after op's B may each have been serialized before op, in any order among themselves
  // and with the completed writes: the values are those reachable by applying a sequence of
  // distinct pending atomics to a legal value. An atomic that returned data takes part only
  // where its returned byte is the value it is applied to, and then leaves exactly the value it
  // computes from what it returned; an AtomicStore leaves every value its byte may take
  // (store_byte_step). vset[m] holds the values after the pending atomics of mask m have been
  // serialized (completed writes may come between them, so every vset[m] holds the legal
  // values too). More than MaxConcAtomics such atomics on one byte is a mismatch.
  function void store_old_values(axl_sb_op op, bit [39:0] a, ref bit [7:0] q[$]);
    axl_sb_op pq[$];
    int unsigned pk[$];  // byte index of `a` in each pending atomic's operand
    bit [255:0] base;
    bit [255:0] vset[];
    bit [255:0] out;
    bit [255:0] all;
    axl_axi_txn t;
    int unsigned n;
    bit [63:0] opnd;
    bit [63:0] cmp;
    bit [63:0] old;
    bit [63:0] nv;
    int unsigned k;
    byte_legal_values(a, op.t_start, op.t_done, q);
    base = '0;
    foreach (q[j]) base[q[j]] = 1'b1;
    foreach (pend_at[i]) begin
      t = pend_at[i].start_txn;
      if (pend_at[i] == op || pend_at[i].t_start > op.t_done) continue;
      n = axl_ref_amo::operand_bytes(t.atop, t.size, t.len);
      if (a < t.addr || a >= t.addr + 40'(n)) continue;
      pq.push_back(pend_at[i]);
      pk.push_back(int'(a - t.addr));
    end
    if (pq.size() == 0) return;
    if (pq.size() > MaxConcAtomics) begin
      error($sformatf(
            "byte %h: %0d pending atomics may precede the AtomicStore of port %0d (AW %0d), > %0d",
            a,
            pq.size(),
            op.port,
            op.t_start,
            MaxConcAtomics
            ));
      return;
    end
    vset = new[1 << pq.size()];
    foreach (vset[m]) vset[m] = base;
    all = '0;
    // A mask's supersets are numerically larger: ascending order visits each state once complete.
    for (int m = 0; m < vset.size(); m++) begin
      all |= vset[m];
      foreach (pq[x]) begin
        if (m[x]) continue;
        t = pq[x].start_txn;
        amo_operands(pq[x], n, opnd, cmp);
        k   = pk[x];
        out = '0;
        if (axl_ref_amo::has_rdata(t.atop)) begin
          old = axl_ref_amo::returned(t.addr, n, pq[x].done_txn.rdata[0], cfg.port_bytes());
          nv  = axl_ref_amo::apply(t.atop, n, old, opnd, cmp);
          if (vset[m][old[8*k+:8]]) out[nv[8*k+:8]] = 1'b1;
        end else begin
          for (int v = 0; v < 256; v++) begin
            if (vset[m][v]) store_byte_step(t.atop, k, n, opnd[8*k+:8], 8'(v), out);
          end
        end
        vset[m|(1<<x)] |= out;
      end
    end
    if (all != base) n_store_reorder++;
    q.delete();
    for (int v = 0; v < 256; v++) if (all[v]) q.push_back(8'(v));
  endfunction

  // Values byte `i` of an n-byte AtomicStore with operand byte `d` may leave on old byte `c`,
  // byte by byte (see store_bytewise): exact for a bitwise operation; the sum with a carry in
  // of 0 or 1 for ADD; the old byte or the operand byte for a maximum or minimum.
  function void store_byte_step(bit [5:0] atop, int unsigned i, int unsigned n, bit [7:0] d,
                                bit [7:0] c, ref bit [255:0] out);
    axl_ref_amo::amo_arith_e e;
    bit [7:0] sum;
    /* verilator lint_off UNUSEDSIGNAL */
    bit [63:0] bitwise;  // one byte used: the function returns 64 bits
    /* verilator lint_on UNUSEDSIGNAL */
    bit lowest;
    e = axl_ref_amo::amo_arith_e'(atop[2:0]);
    lowest = atop[3] ? (i == n - 1) : (i == 0);
    case (e)
      axl_ref_amo::AMO_ADD: begin
        sum = c + d;
        out[sum] = 1'b1;
        sum = sum + 8'd1;
        if (!lowest) out[sum] = 1'b1;
      end
      axl_ref_amo::AMO_CLR, axl_ref_amo::AMO_EOR, axl_ref_amo::AMO_SET: begin
        bitwise = axl_ref_amo::apply(atop, 1, {56'd0, c}, {56'd0, d}, 64'd0);
        out[bitwise[7:0]] = 1'b1;
      end
      axl_ref_amo::AMO_SMAX, axl_ref_amo::AMO_SMIN, axl_ref_amo::AMO_UMAX,
          axl_ref_amo::AMO_UMIN: begin
        out[c] = 1'b1;
        out[d] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // Values each byte of an AtomicStore's result may take when its legal old values are too many
  // to enumerate together: a superset computed byte by byte. A bitwise operation acts on each
  // byte alone (exact). An ADD byte is the old byte plus the operand byte plus a carry of 0 or
  // 1 from the bytes below it (in the arithmetic's byte order). A maximum or minimum leaves
  // either the old value or the operand, so each byte is an old byte or the operand byte.
  function void store_bytewise(bit [5:0] atop, int unsigned n, bit [63:0] opnd,
                               ref bit [7:0] cval[8][256], ref int csz[8], ref bit newv[8][256]);
    axl_ref_amo::amo_arith_e e;
    bit [7:0] c;
    bit [7:0] d;
    bit [7:0] sum;
    /* verilator lint_off UNUSEDSIGNAL */
    bit [63:0] bitwise;  // one byte used: the function returns 64 bits
    /* verilator lint_on UNUSEDSIGNAL */
    bit lowest;
    e = axl_ref_amo::amo_arith_e'(atop[2:0]);
    for (int unsigned i = 0; i < n; i++) begin
      d = opnd[8*i+:8];
      // The least significant byte of the arithmetic has no carry in.
      lowest = atop[3] ? (i == n - 1) : (i == 0);
      for (int j = 0; j < csz[i]; j++) begin
        c = cval[i][j];
        case (e)
          axl_ref_amo::AMO_ADD: begin
            sum = c + d;
            newv[i][sum] = 1'b1;
            sum = sum + 8'd1;
            if (!lowest) newv[i][sum] = 1'b1;
          end
          axl_ref_amo::AMO_CLR, axl_ref_amo::AMO_EOR, axl_ref_amo::AMO_SET: begin
            bitwise = axl_ref_amo::apply(atop, 1, {56'd0, c}, {56'd0, d}, 64'd0);
            newv[i][bitwise[7:0]] = 1'b1;  // the upper bytes of a 1-byte result are zero
          end
          axl_ref_amo::AMO_SMAX, axl_ref_amo::AMO_SMIN, axl_ref_amo::AMO_UMAX,
              axl_ref_amo::AMO_UMIN: begin
            newv[i][c] = 1'b1;
            newv[i][d] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  endfunction

  // Records a value written to byte `a` by `op`; `src` is the wid of the write whose value an
  // atomic returned (0: the settled content), -1 when not known or not an atomic.
  function void add_hist(bit [39:0] a, bit [7:0] v, axl_sb_op op, longint src);
    if (watch_on && a == watch_addr) begin
      $display("[%0t] SB WATCH %h: write %0d port %0d %s (AW %0d, B %0d) value %h src %0d", $time,
               a, op.wid, op.port, op.start_txn.sprint(), op.t_start, op.t_done, v, src);
    end
    if (!hist.exists(a)) hist[a] = new();
    hist[a].add(v, op.t_start, op.t_done, op.wid, op.port, op.id, src);
    ref_mem.note_written(a, v);
  endfunction

  // Index of the entry of write `w` in `h` (the first alternative), -1 when not held.
  function int idx_of(axl_sb_byte_hist h, int unsigned w);
    foreach (h.wid[i]) if (h.wid[i] == w) return i;
    return -1;
  endfunction

  // One byte of an atomic that returned `oldv`: records the read, and (with `writes`) the
  // value `nv` it writes, ordered right after the write whose value it returned (when it
  // changed the byte and that write is the only one with that value). Returns 0 when
  // that order is impossible: another atomic already returned the same write's value, or a
  // write known to follow that write is known to precede this atomic. With `pend_src` (another
  // pending atomic may have written `oldv`, pend_may_write) the read is not recorded and the
  // value written is not ordered.
  function bit amo_commit_byte(bit [39:0] a, bit [7:0] oldv, bit [7:0] nv, axl_sb_op op, bit writes,
                               bit pend_src);
    axl_sb_byte_hist h;
    longint src;
    int si;
    int ai;
    bit ok;
    bit unused_ovl;
    bit unused_amb;
    ok = 1'b1;
    if (pend_src) begin
      if (writes) add_hist(a, nv, op, -1);
      return 1'b1;
    end
    void'(byte_ok(a, oldv, op.t_start, op.t_done, unused_ovl, unused_amb, 1'b1));
    src = last_src;
    if (!writes) return 1'b1;
    // An atomic that leaves the byte's value unchanged cannot be told from the write it read:
    // it is not ordered here (a later atomic may have returned its value as well).
    if (nv == oldv) src = -1;
    add_hist(a, nv, op, src);
    if (src < 0) return 1'b1;
    n_amo_strict++;
    h  = hist[a];
    ai = h.size() - 1;
    si = (src == 0) ? -1 : idx_of(h, 32'(src));
    if (src != 0 && si < 0) return 1'b1;  // the source is no longer held: nothing to order
    for (int j = 0; j < ai; j++) begin
      if (h.wid[j] == op.wid) continue;
      if (h.amo_src[j] == src) ok = 1'b0;  // two atomics right after one write
      if (src == 0 || h.precedes(si, j)) begin
        if (h.wid[j] != 32'(src)) begin
          h.add_edge(op.wid, h.wid[j]);
          n_order_edges++;
        end
      end
    end
    if (src != 0) h.add_edge(32'(src), op.wid);
    if (h.cyclic()) ok = 1'b0;
    return ok;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reads
  // ------------------------------------------------------------------------------------------
  function void process_pending();
    longint aw_min;
    aw_min = oldest_open_aw();
    for (int i = 0; i < pend_rd.size(); i++) begin
      if (pend_rd[i].t_done < aw_min) begin
        check_read(pend_rd[i]);
        pend_rd.delete(i);
        i--;
      end else if (pend_rd[i].t_done == now) begin
        n_reads_deferred++;
      end
    end
  endfunction

  // Entries of byte `a` whose value an access between t_ar and t_rd may return (see the
  // header); -1 stands for the settled content.
  function void candidates(bit [39:0] a, longint t_ar, longint t_rd, ref int q[$]);
    axl_sb_byte_hist h;
    bit any_before;
    bit ok;
    int k;
    q.delete();
    h = hist[a];
    any_before = 1'b0;
    for (int i = 0; i < h.size(); i++) if (h.t_b[i] < t_ar) any_before = 1'b1;
    foreach (h.obs_t[o]) if (h.obs_t[o] < t_ar) any_before = 1'b1;
    if (!any_before) q.push_back(-1);
    for (int i = 0; i < h.size(); i++) begin
      if (!(h.t_b[i] < t_ar || h.t_aw[i] <= t_rd)) continue;
      ok = 1'b1;
      for (int j = 0; j < h.size() && ok; j++) begin
        if (h.t_b[j] < t_ar && h.precedes(i, j)) ok = 1'b0;
      end
      foreach (h.obs_t[o]) begin
        if (!ok) break;
        if (h.obs_t[o] >= t_ar) continue;
        k = idx_of(h, h.obs_wid[o]);
        if (k >= 0 && h.precedes(i, k)) ok = 1'b0;
      end
      if (ok) q.push_back(i);
    end
  endfunction

  // Whether `v` is a legal value of byte `a` for a read between t_ar and t_rd (see the header).
  // `ovl`: a write overlapping the read was a candidate; `amb`: more than one value was legal.
  // With `record` the value returned is an observation: when it names exactly one write W, W is
  // ordered after every write that completed before the read started and after every write an
  // earlier read returned, later reads may not return a value ordered before W, and the other
  // alternatives of W (an AtomicStore) are dropped; `last_src` is then W's wid (0: the settled
  // content alone, -1: not one write).
  function bit byte_ok(bit [39:0] a, bit [7:0] v, longint t_ar, longint t_rd, output bit ovl,
                       output bit amb, input bit record = 1'b1);
    axl_sb_byte_hist h;
    int q[$];
    int m[$];
    bit set_match;
    int unsigned w;
    bit one;
    int k;
    ovl = 1'b0;
    amb = 1'b0;
    last_src = -1;
    if (!hist.exists(a)) begin
      if (!ref_mem.settled_ok(a, v)) return 1'b0;
      if (record) ref_mem.pin(a, v);
      last_src = 0;
      amb = ref_mem.settled_unknown(a);
      return 1'b1;
    end
    h = hist[a];
    candidates(a, t_ar, t_rd, q);
    set_match = 1'b0;
    foreach (q[c]) begin
      if (q[c] < 0) begin
        if (ref_mem.settled_ok(a, v)) set_match = 1'b1;
      end else begin
        if (h.t_b[q[c]] >= t_ar) ovl = 1'b1;
        if (h.val[q[c]] == v) m.push_back(q[c]);
      end
    end
    amb = q.size() > 1;
    if (!set_match && m.size() == 0) return 1'b0;
    if (!record) return 1'b1;
    if (set_match && m.size() == 0) begin
      ref_mem.pin(a, v);
      last_src = 0;
      return 1'b1;
    end
    if (set_match) return 1'b1;
    one = 1'b1;
    w   = h.wid[m[0]];
    foreach (m[c]) if (h.wid[m[c]] != w) one = 1'b0;
    if (!one) return 1'b1;
    last_src = longint'(w);
    for (int j = 0; j < h.size(); j++) begin
      if (h.wid[j] != w && h.t_b[j] < t_ar && !h.precedes(j, m[0])) begin
        h.add_edge(h.wid[j], w);
        n_order_edges++;
      end
    end
    foreach (h.obs_t[o]) begin
      if (h.obs_t[o] >= t_ar || h.obs_wid[o] == w) continue;
      k = idx_of(h, h.obs_wid[o]);
      if (k >= 0 && !h.precedes(k, m[0])) begin
        h.add_edge(h.obs_wid[o], w);
        n_order_edges++;
      end
    end
    h.obs_t.push_back(t_rd);
    h.obs_wid.push_back(w);
    for (int j = h.size() - 1; j >= 0; j--) if (h.wid[j] == w && h.val[j] != v) h.remove(j);
    return 1'b1;
  endfunction

  // Whether byte `a` may hold `v` once every write has completed: the settled content, or a
  // write that no other write is known to follow.
  function bit final_ok(bit [39:0] a, bit [7:0] v);
    axl_sb_byte_hist h;
    bit last;
    if (!hist.exists(a)) return ref_mem.settled_ok(a, v);
    h = hist[a];
    for (int i = 0; i < h.size(); i++) begin
      last = 1'b1;
      for (int j = 0; j < h.size(); j++) if (h.precedes(i, j)) last = 1'b0;
      if (last && h.val[i] == v) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Legal values of byte `a`, for the mismatch message.
  function string byte_candidates(bit [39:0] a);
    string s;
    axl_sb_byte_hist h;
    if (!hist.exists(a)) return $sformatf("%h", ref_mem.get_byte(a));
    h = hist[a];
    s = $sformatf("settled %h;", ref_mem.get_byte(a));
    for (int i = 0; i < h.size(); i++) begin
      s = {s, $sformatf(" %h(aw %0d b %0d)", h.val[i], h.t_aw[i], h.t_b[i])};
    end
    return s;
  endfunction

  // First and last byte of beat `i` of the burst of `s`; 0 when the beat has no lane.
  function bit beat_range(axl_axi_txn s, int unsigned i, output bit [39:0] lo,
                          output bit [39:0] hi);
    bit [15:0] lanes;
    bit any;
    int unsigned bus;
    bus = cfg.port_bytes();
    lanes = axl_ref_axi::beat_lanes(s.addr, s.len, s.size, s.burst, i, bus);
    any = 1'b0;
    lo = '0;
    hi = '0;
    for (int unsigned l = 0; l < bus; l++) begin
      if (!lanes[l]) continue;
      if (!any) lo = axl_ref_axi::lane_addr(s.addr, s.len, s.size, s.burst, i, l, bus);
      hi  = axl_ref_axi::lane_addr(s.addr, s.len, s.size, s.burst, i, l, bus);
      any = 1'b1;
    end
    return any;
  endfunction

  // Poison of the bytes of beat `i` of the burst of `s` (axl_ref_mem::poison_state).
  function int beat_poison(axl_axi_txn s, int unsigned i, longint t_ar, longint t_rd);
    bit [39:0] lo;
    bit [39:0] hi;
    if (!beat_range(s, i, lo, hi)) return 0;
    return ref_mem.poison_range(lo, hi, t_ar, t_rd);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register-armed injections (see the header)
  // ------------------------------------------------------------------------------------------
  // A double-bit injection armed at cycle `t` (before its register write) in `bank`, word
  // index `word` (0 to 7) of the line it lands on.
  function void inj_armed(int unsigned bank, int unsigned word, longint t);
    inj_t e;
    e.bank = bank;
    e.word = word;
    e.t_arm = t;
    e.tied = 1'b0;
    e.at = '0;
    inj_q.push_back(e);
  endfunction

  // Whether SLVERR on bytes [lo, hi] of one line, answered by `t_done`, is explained together
  // with every SLVERR accepted before it (see the header); if so it is recorded.
  function bit inj_explains(bit [39:0] lo, bit [39:0] hi, longint t_done);
    inj_obs_t o;
    inj_t saved[$];
    int saved_word[bit [36:0]];
    o.lo = lo[39:3];
    o.hi = hi[39:3];
    o.bank = ref_mem.map.bank_of(lo[39:6]);
    o.t_done = t_done;
    // A word of the range already tied, by an injection armed by then: nothing changes.
    for (bit [36:0] w = o.lo; w <= o.hi; w++) begin
      if (inj_word.exists(w) && inj_q[inj_word[w]].t_arm <= t_done) begin
        if (!inj_seen(o)) inj_obs.push_back(o);
        return 1'b1;
      end
    end
    // A free injection for a word of the range: tied to it.
    for (bit [36:0] w = o.lo; w <= o.hi; w++) begin
      if (inj_word.exists(w)) continue;
      foreach (inj_q[k]) begin
        if (inj_fits(k, w, o)) begin
          inj_tie(k, w);
          inj_obs.push_back(o);
          return 1'b1;
        end
      end
    end
    // Else every tie is chosen again, for all answers at once; none found: the ties stay.
    saved = inj_q;
    saved_word = inj_word;
    inj_obs.push_back(o);
    foreach (inj_q[k]) inj_q[k].tied = 1'b0;
    inj_word.delete();
    if (inj_solve()) return 1'b1;
    void'(inj_obs.pop_back());
    inj_q = saved;
    inj_word = saved_word;
    return 1'b0;
  endfunction

  // Injection `k` is free and may have poisoned word `w` before answer `o`.
  function bit inj_fits(int k, bit [36:0] w, inj_obs_t o);
    return !inj_q[k].tied && inj_q[k].bank == o.bank && w[2:0] == 3'(inj_q[k].word)
        && inj_q[k].t_arm <= o.t_done;
  endfunction

  function void inj_tie(int k, bit [36:0] w);
    inj_q[k].tied = 1'b1;
    inj_q[k].at   = w;
    inj_word[w]   = k;
  endfunction

  // Explains every recorded answer at once: a depth-first search over the answers in order,
  // each taking a word of its range that is tied already (by an injection armed by then) or a
  // free injection that fits a word not tied; on a dead end the last choice is undone and the
  // next one tried. Options of answer i are numbered j = word offset * (injections + 1) + 1 + k
  // (k = -1: the word is tied already). The answers are few (distinct SLVERR ranges of a run)
  // and span two words at most, so the search stays small.
  function bit inj_solve();
    int n;
    int nk;
    int i;
    int j;
    int k;
    int nopt;
    bit found;
    bit [36:0] w;
    inj_obs_t o;
    int choice[];
    int made[];
    n = inj_obs.size();
    nk = inj_q.size();
    choice = new[n];
    made = new[n];
    i = 0;
    j = 0;
    while (i >= 0 && i < n) begin
      o = inj_obs[i];
      nopt = int'(o.hi - o.lo + 1) * (nk + 1);
      found = 1'b0;
      for (; j < nopt; j++) begin
        w = o.lo + 37'(j / (nk + 1));
        k = j % (nk + 1) - 1;
        if (k < 0) begin
          found = inj_word.exists(w) && inj_q[inj_word[w]].t_arm <= o.t_done;
        end else if (!inj_word.exists(w) && inj_fits(k, w, o)) begin
          inj_tie(k, w);
          found = 1'b1;
        end
        if (found) break;
      end
      if (found) begin
        choice[i] = j;
        made[i]   = k;
        i++;
        j = 0;
      end else begin
        i--;
        if (i >= 0) begin
          if (made[i] >= 0) begin
            inj_word.delete(inj_q[made[i]].at);
            inj_q[made[i]].tied = 1'b0;
          end
          j = choice[i] + 1;
        end
      end
    end
    return i == n;
  endfunction

  // Whether an answer of the same range is recorded already; its time becomes the earlier of
  // the two (the tie that explains `o` explains that range by then).
  function bit inj_seen(inj_obs_t o);
    foreach (inj_obs[i]) begin
      if (inj_obs[i].lo == o.lo && inj_obs[i].hi == o.hi) begin
        if (o.t_done < inj_obs[i].t_done) inj_obs[i].t_done = o.t_done;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit inj_explains_beat(axl_axi_txn s, int unsigned i, longint t_done);
    bit [39:0] lo;
    bit [39:0] hi;
    if (!beat_range(s, i, lo, hi)) return 1'b0;
    return inj_explains(lo, hi, t_done);
  endfunction

  // ------------------------------------------------------------------------------------------
  // R beat accounting (see the header)
  // ------------------------------------------------------------------------------------------
  // One R handshake of port `p` outside reset, counted by the environment.
  function void count_r_beat(int p);
    n_r_hs[p]++;
  endfunction

  // R beats received so far by a read or an atomic that returns data (0 for any other).
  function int unsigned r_beats_of(axl_axi_txn t);
    if (t.kind == AXL_TXN_READ) return t.r_count;
    if (t.atop != 6'd0 && axl_ref_amo::has_rdata(t.atop)) return t.r_count;
    return 0;
  endfunction

  // Every R handshake of each port was examined, dropped by a reset or is still in flight.
  function void check_r_tally();
    int unsigned fl[SbPorts];
    foreach (fl[p]) fl[p] = 0;
    foreach (open_rd[i]) fl[open_rd[i].port] += r_beats_of(open_rd[i].start_txn);
    foreach (pend_rd[i]) fl[pend_rd[i].port] += r_beats_of(pend_rd[i].start_txn);
    foreach (open_wr[i]) fl[open_wr[i].port] += r_beats_of(open_wr[i].start_txn);
    for (int p = 0; p < cfg.num_ports; p++) begin
      $display("SCOREBOARD: port %0d: R beats on the bus %0d, examined %0d, dropped by reset %0d%s",
               p, n_r_hs[p], n_r_seen[p], n_r_reset[p], fl[p] != 0 ? $sformatf(", in flight %0d",
                                                                               fl[p]) : "");
      if (n_r_hs[p] != n_r_seen[p] + n_r_reset[p] + fl[p]) begin
        error($sformatf(
              "port %0d: %0d R beats on the bus, %0d accounted for (examined, dropped, in flight)",
              p,
              n_r_hs[p],
              n_r_seen[p] + n_r_reset[p] + fl[p]
              ));
      end
    end
  endfunction

  function void check_read(axl_sb_op op);
    axl_axi_txn s;
    axl_axi_txn d;
    int unsigned beats;
    int unsigned seen;
    bit [1:0] exp;
    bit [15:0] lanes;
    bit [39:0] a;
    bit [7:0] v;
    bit ovl;
    bit amb;
    bit any_ovl;
    bit any_err;
    int pst;
    int unsigned bus;
    int unsigned bad;
    s   = op.start_txn;
    d   = op.done_txn;
    bus = cfg.port_bytes();
    n_reads_checked++;
    if (s.lock) n_excl_reads++;
    if (d.addr != s.addr || d.len != s.len || d.id != s.id) begin
      error($sformatf(
            "port %0d: R burst matched to %s but the monitor reports %s",
            op.port,
            s.sprint(),
            d.sprint()
            ));
    end
    beats = int'(s.len) + 1;
    // The monitor sizes the burst's records from ARLEN; r_count is what came on the bus.
    if (d.r_count != beats || d.rdata.size() != int'(beats) || d.rresp.size() != int'(beats)) begin
      error($sformatf(
            "port %0d: %s: %0d R beats on the bus (%0d recorded), ARLEN+1 = %0d",
            op.port,
            s.sprint(),
            d.r_count,
            d.rdata.size(),
            beats
            ));
      n_r_seen[op.port] += d.r_count;
      return;
    end
    any_ovl = 1'b0;
    any_err = 1'b0;
    bad = 0;
    seen = 0;
    for (int unsigned i = 0; i < beats; i++) begin
      seen++;
      n_r_beats_resp++;
      exp = ref_mem.read_resp(s.addr, s.len, s.size, s.burst, bus, i);
      if (exp != 2'b00) any_err = 1'b1;
      if (s.lock) exp = ref_mem.excl_read_resp(s.addr, s.len, s.size, exp);
      // A beat overlapping a poisoned word answers SLVERR (either, while the poison is open).
      if (!ref_mem.read_data_defined(exp)) pst = 0;
      else pst = beat_poison(s, i, op.t_start, op.t_done);
      if (pst == 1 || (pst == 2 && 2'(d.rresp[i]) === 2'b10)) begin
        exp = 2'b10;
        n_poison_beats++;
        any_err = 1'b1;
      end else if (ref_mem.read_data_defined(
              exp
          ) && 2'(d.rresp[i]) === 2'b10 && inj_explains_beat(
              s, i, op.t_done
          )) begin
        exp = 2'b10;
        n_slverr_inj++;
      end
      if (2'(d.rresp[i]) !== exp) begin
        error($sformatf(
              "port %0d: %s: beat %0d RRESP %0d, expected %0d",
              op.port,
              s.sprint(),
              i,
              d.rresp[i],
              exp
              ));
        continue;
      end
      if (!ref_mem.read_data_defined(exp)) continue;
      n_read_beats_checked++;
      lanes = axl_ref_axi::beat_lanes(s.addr, s.len, s.size, s.burst, i, bus);
      for (int unsigned l = 0; l < bus; l++) begin
        if (!lanes[l]) continue;
        a = axl_ref_axi::lane_addr(s.addr, s.len, s.size, s.burst, i, l, bus);
        v = d.rdata[i][8*l+:8];
        n_bytes_checked++;
        if (watch_on && a == watch_addr) begin
          $display("[%0t] SB WATCH %h: read port %0d %s (AR %0d, last R %0d) returned %h; %s",
                   $time, a, op.port, s.sprint(), op.t_start, op.t_done, v, byte_candidates(a));
        end
        if ($isunknown(d.rdata[i][8*l+:8])) begin
          bad++;
          if (bad <= 4) begin
            error($sformatf(
                  "port %0d: %s: beat %0d byte %h is unknown (%h)",
                  op.port,
                  s.sprint(),
                  i,
                  a,
                  d.rdata[i][8*l+:8]
                  ));
          end
        end else if (!byte_ok(a, v, op.t_start, op.t_done, ovl, amb)) begin
          bad++;
          if (bad <= 4) begin
            error($sformatf(
                  "port %0d: %s (AR %0d, last R %0d): beat %0d byte %h read %h, legal: %s",
                  op.port,
                  s.sprint(),
                  op.t_start,
                  op.t_done,
                  i,
                  a,
                  v,
                  byte_candidates(
                      a
                  )
                  ));
          end
        end
        if (ovl) any_ovl = 1'b1;
        if (amb) n_bytes_ambiguous++;
      end
    end
    if (bad > 4) error($sformatf("port %0d: %s: %0d bytes wrong in all", op.port, s.sprint(), bad));
    n_r_seen[op.port] += seen;
    if (seen != d.r_count) begin
      error($sformatf(
            "port %0d: %s: %0d of its %0d R beats examined", op.port, s.sprint(), seen, d.r_count));
    end
    if (any_ovl) n_reads_overlap++;
    if (any_err) n_resp_err_reads++;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Settling: drops writes no read can see any more and folds a byte's last write into the model
  // ------------------------------------------------------------------------------------------
  function void fold();
    longint t_min;
    longint aw_min;
    bit dead[];
    bit any_dead;
    bit sentinel_dead;
    axl_sb_byte_hist h;
    bit [39:0] done_addr[$];
    t_min  = oldest_open_ar();
    aw_min = oldest_open_aw();
    foreach (hist[a]) begin
      h = hist[a];
      // A write is dead once a write known to follow it completed before every read that is
      // still to be checked started.
      dead = new[h.size()];
      any_dead = 1'b0;
      for (int i = 0; i < h.size(); i++) begin
        dead[i] = 1'b0;
        for (int j = 0; j < h.size(); j++) begin
          if (h.t_b[j] < t_min && h.precedes(i, j)) dead[i] = 1'b1;
        end
        if (dead[i]) any_dead = 1'b1;
      end
      if (any_dead) begin
        for (int i = h.size() - 1; i >= 0; i--) if (dead[i]) h.remove(i);
        h.prune_refs();
      end
      sentinel_dead = 1'b0;
      for (int i = 0; i < h.size(); i++) if (h.t_b[i] < t_min) sentinel_dead = 1'b1;
      // The last write becomes the settled content when no read can still see the older value
      // and every write in flight started after it completed (so any of them follows it).
      if (h.size() == 1 && sentinel_dead && h.t_b[0] < aw_min) begin
        ref_mem.set_byte(a, h.val[0]);
        done_addr.push_back(a);
      end
    end
    foreach (done_addr[i]) hist.delete(done_addr[i]);
    prune_excl_obs(t_min);
    ref_mem.prune_poison(t_min);
    n_errors += ref_mem.take_image_errors();
  endfunction

  // Drops the write observations of the exclusive monitor models that ended before every
  // reservation still held and every read still unchecked (an exclusive read among them takes
  // its reservation at completion) started.
  function void prune_excl_obs(longint t_min);
    longint m;
    m = t_min;
    foreach (ref_mem.excl[p]) begin
      if (ref_mem.excl[p].oldest_resv() < m) m = ref_mem.excl[p].oldest_resv();
    end
    axl_ref_excl::prune(m);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------------------------------
  function void drain_mailboxes();
    axl_axi_txn t;
    for (int p = 0; p < cfg.num_ports; p++) begin
      // A transaction whose start is still here is in no list: its beats are counted here (a
      // completion left here belongs to a transaction of the lists, counted at enter_reset).
      while (start_mbx[p].try_get(
          t
      ) != 0) begin
        n_dropped_reset++;
        n_r_reset[p] += r_beats_of(t);
      end
      while (done_mbx[p].try_get(
          t
      ) != 0) begin
      end
    end
  endfunction

  function void enter_reset();
    in_reset = 1'b1;
    n_resets++;
    n_dropped_reset += open_rd.size() + open_wr.size() + pend_rd.size() + pend_at.size();
    foreach (open_rd[i]) n_r_reset[open_rd[i].port] += r_beats_of(open_rd[i].start_txn);
    foreach (pend_rd[i]) n_r_reset[pend_rd[i].port] += r_beats_of(pend_rd[i].start_txn);
    foreach (open_wr[i]) n_r_reset[open_wr[i].port] += r_beats_of(open_wr[i].start_txn);
    // A write in flight may have reached memory or not, in part: its bytes may hold anything.
    foreach (open_wr[i]) forget_burst(open_wr[i].start_txn);
    foreach (pend_at[i]) forget_burst(pend_at[i].start_txn);
    for (int p = 0; p < SbPorts; p++) begin
      for (int i = 0; i < NumIds; i++) begin
        rd_q[p][i].delete();
        wr_q[p][i].delete();
      end
    end
    open_rd.delete();
    open_wr.delete();
    pend_rd.delete();
    pend_at.delete();
    hist.delete();
    excl_passed.delete();
  endfunction

  // Every byte of the burst of `s` may hold any value.
  function void forget_burst(axl_axi_txn s);
    bit [15:0] lanes;
    int unsigned bus;
    bus = cfg.port_bytes();
    for (int unsigned i = 0; i <= s.len; i++) begin
      lanes = axl_ref_axi::beat_lanes(s.addr, s.len, s.size, s.burst, i, bus);
      for (int unsigned l = 0; l < bus; l++) begin
        if (lanes[l])
          ref_mem.forget_byte(axl_ref_axi::lane_addr(s.addr, s.len, s.size, s.burst, i, l, bus));
      end
    end
  endfunction

  // The cache comes out of reset empty and has lost its dirty lines: each byte holds one of the
  // values written to it, which the DRAM image must show; the first read of the byte fixes it.
  function void leave_reset();
    in_reset = 1'b0;
    ref_mem.after_reset();
    n_errors += ref_mem.take_image_errors();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Prints the figures; with tally_on also checks the R beat accounting, and that a run whose
  // ports carried R beats had the data of at least one beat checked.
  function void report();
    int unsigned hs;
    n_errors += ref_mem.take_image_errors();
    $display("SCOREBOARD: reads checked %0d (beats %0d, bytes %0d), writes checked %0d",
             n_reads_checked, n_read_beats_checked, n_bytes_checked, n_writes_checked);
    $display("SCOREBOARD: R beats checked %0d (response), %0d (response and data)", n_r_beats_resp,
             n_read_beats_checked);
    if (tally_on) begin
      check_r_tally();
      hs = 0;
      foreach (n_r_hs[p]) hs += n_r_hs[p];
      if (hs != 0 && n_read_beats_checked == 0) begin
        error($sformatf("%0d R beats on the bus and the data of none was checked", hs));
      end
    end
    $display("SCOREBOARD: overlapping reads %0d, ambiguous bytes %0d, deferred reads %0d",
             n_reads_overlap, n_bytes_ambiguous, n_reads_deferred);
    $display("SCOREBOARD: reads with error responses %0d, writes with error responses %0d",
             n_resp_err_reads, n_resp_err_writes);
    // A format built by concatenation prints nothing in this simulator: one literal each.
    $display("SCOREBOARD: atomics %0d (stores with results bounded byte by byte %0d)",
             n_atomics_checked, n_store_bytewise);
    $display("SCOREBOARD: AtomicStore bytes that may follow a pending atomic %0d", n_store_reorder);
    $display("SCOREBOARD: exclusive reads %0d, exclusive writes passed %0d, failed %0d",
             n_excl_reads, n_excl_pass, n_excl_fail);
    $display("SCOREBOARD: coherence-order facts derived %0d, atomic bytes serialized %0d",
             n_order_edges, n_amo_strict);
    $display("SCOREBOARD: atomic bytes another pending atomic may have written %0d",
             n_amo_pend_src);
    $display("SCOREBOARD: R beats expected SLVERR for poison %0d, poisoned words %0d",
             n_poison_beats, ref_mem.poison.num());
    $display("SCOREBOARD: SLVERR explained by register injections %0d (%0d armed, %0d words)",
             n_slverr_inj, inj_q.size(), inj_word.num());
    $display("SCOREBOARD: resets %0d, dropped by reset %0d, open bytes %0d, mismatches %0d",
             n_resets, n_dropped_reset, hist.num(), n_errors);
  endfunction

endclass
