// DRAM device model: AXI4 subordinate on one manager port of the cache.
//
// Accepts INCR and WRAP bursts with any ID, many outstanding. A read is answered no earlier
// than lat cycles after its AR handshake (lat uniform in [lat_min, lat_max] per burst), a write
// lat cycles after the later of its AW handshake and its last W beat. Responses stay in order
// within an ID; with `reorder` they may be returned in any order across IDs, and with
// `interleave` R beats of different IDs may alternate ("AMBA AXI and ACE Protocol
// Specification", A5 Transaction identifiers and ordering: read data of different IDs may be
// interleaved in AXI4; write data may not). Every channel can be backpressured at random.
//
// Memory semantics. Read data is taken from memory at the AR handshake; a write is applied to
// memory when its B is presented. This is the weakest ordering AXI allows (only a read issued
// after B must see the write), so a requester that issues a read of a line before the B of its
// write-back gets the old data and the error is visible. Bytes never written read as
// axl_dv_init_byte(addr). The memory is a static member: every instance is one DRAM behind all
// manager ports, as the cache's hash may move a line from one port to another.
//
// Poison (AMBA 5 Poison signalling on WUSER and RUSER, one bit per 64 data bits): a W beat
// with the poison bit of a 64-bit granule set poisons that word of memory; a W beat that
// writes all eight bytes of a granule without poison clears it. A read returns each beat's
// poison bits on RUSER, sampled at the AR handshake like the data.
//
// Errors. add_err_range() makes every burst that touches [lo, hi] answer with a response
// (SLVERR or DECERR) on reads, writes or both; err_ppm answers a random share of bursts with
// err_resp. An erroneous read returns random data; an erroneous write changes no memory. Each
// injected error is recorded in err_log.
//
// Refill record. For every line (axl_pkg::LineBytes) that a read burst covers, rd_end keeps the
// model's `cycle` of that burst's last R beat handshake, the latest such burst only, since
// reset_stats(). A test that asks whether a line's refill had ended at a given time reads it in
// every instance (the cache's hash may send a line to either manager port) and converts
// `cycle` to its own time base (every instance counts the clocking events of sub_cb from the
// start of run()).
//
// The model checks what it receives and reports violations with $error, independent of the
// protocol checkers: attributes outside the AXI rules or outside what the cache uses as a
// manager (FIXED, atomics, exclusives), unknown values, WLAST not on beat AWLEN+1, strobes
// outside the transfer window, W data with no AW for a long time, B or R never taken.
class axl_dram_model;

  localparam int NumIds = 64;

  typedef bit [39-axl_pkg::OffW:0] line_t;  // line address

  typedef struct {
    bit [39:0] lo;
    bit [39:0] hi;
    axl_pkg::axl_resp_e resp;
    bit rd;
    bit wr;
  } err_range_t;

  virtual axl_axi_dram_if vif;
  int idx;
  int bus_bytes;

  // Knobs
  int lat_min;  // cycles from the request to the first response beat
  int lat_max;
  bit reorder;  // responses may leave in any order across IDs
  bit interleave;  // with reorder: R beats of different IDs may alternate
  int ar_ready_pct;  // probability of each ready being high in a cycle
  int aw_ready_pct;
  int w_ready_pct;
  int r_gap_pct;  // probability of an idle cycle before an R beat
  int b_gap_pct;  // probability of an idle cycle before a B
  int max_rd;  // reads accepted and not yet answered
  int max_wr;  // writes accepted and not yet answered
  int max_w_ahead;  // complete W bursts buffered ahead of their AW
  int w_orphan_cycles;  // W data without AW for longer is an error
  int stall_cycles;  // R or B valid and not taken for longer is an error
  bit strict_subset;  // AxLOCK and AWATOP are errors (the cache never issues them downstream)

  // Error injection
  err_range_t err_ranges[$];
  int err_ppm;
  axl_pkg::axl_resp_e err_resp;
  axl_axi_txn err_log[$];

  // Backing memory shared by all instances
  static bit [7:0] mem[bit [39:0]];
  static bit poison[bit [36:0]];  // poisoned 64-bit words, by word address

  // Statistics
  longint cycle;
  int n_reads;
  int n_writes;
  longint n_r_beats;
  longint n_w_beats;
  longint r_first_cycle;  // first and last R beat handshake
  longint r_last_cycle;
  longint w_first_cycle;  // first and last W beat handshake
  longint w_last_cycle;
  int n_errors;  // violations found in the received traffic
  longint rd_end[line_t];  // per line: last R beat of its latest read burst

  // Read side
  protected axl_axi_txn rd_list[$];  // accepted reads in AR order
  protected bit [1:0] rd_user[$][$];  // RUSER of each beat of the reads in rd_list
  protected axl_axi_txn r_cur;  // burst being returned (no interleaving)
  protected bit r_act;  // R valid driven
  protected axl_axi_txn r_sel;  // burst whose beat is on R
  protected int r_stall;
  protected bit ar_rdy;
  // Write side
  protected axl_axi_txn aw_wait[$];  // accepted AWs without their W data, in AW order
  protected logic [127:0] w_cur_data[$];  // beats of the W burst being received
  protected logic [15:0] w_cur_strb[$];
  protected logic [1:0] w_cur_user[$];
  protected logic [1:0] w_done_user[$][$];
  protected logic [1:0] w_user_of[$][$];  // WUSER of each beat of the writes in w_user_txn
  protected axl_axi_txn w_user_txn[$];  // writes matched with their data, until committed
  protected logic [127:0] w_done_data[$][$];  // complete W bursts ahead of their AW
  protected logic [15:0] w_done_strb[$][$];
  protected longint w_done_cycle[$];
  protected axl_axi_txn b_list[$];  // writes with all data, awaiting B, in completion order
  protected bit b_act;
  protected axl_axi_txn b_sel;
  protected int b_stall;
  protected bit aw_rdy;
  protected bit w_rdy;

  function new(virtual axl_axi_dram_if bus, int mem_idx, int nbus);
    vif = bus;
    idx = mem_idx;
    bus_bytes = nbus;
    lat_min = 10;
    lat_max = 40;
    reorder = 1'b1;
    interleave = 1'b0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    b_gap_pct = 0;
    max_rd = 64;
    max_wr = 64;
    max_w_ahead = 16;
    w_orphan_cycles = 5000;
    stall_cycles = 100000;
    strict_subset = 1'b1;
    err_ppm = 0;
    err_resp = axl_pkg::AXL_RESP_SLVERR;
    cycle = 0;
    n_errors = 0;
    reset_stats();
    clear_state();
  endfunction

  // Fixed latency, in order, no backpressure: the memory of the performance tests.
  function void set_fixed_latency(int lat);
    lat_min = lat;
    lat_max = lat;
    reorder = 1'b0;
    interleave = 1'b0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    b_gap_pct = 0;
    max_rd = 1 << 30;
    max_wr = 1 << 30;
  endfunction

  function void add_err_range(bit [39:0] lo, bit [39:0] hi, axl_pkg::axl_resp_e resp, bit rd,
                              bit wr);
    err_range_t e;
    e.lo   = lo;
    e.hi   = hi;
    e.resp = resp;
    e.rd   = rd;
    e.wr   = wr;
    err_ranges.push_back(e);
  endfunction

  function void clear_err_ranges();
    err_ranges.delete();
  endfunction

  function void reset_stats();
    n_reads = 0;
    n_writes = 0;
    n_r_beats = 0;
    n_w_beats = 0;
    r_first_cycle = -1;
    r_last_cycle = -1;
    w_first_cycle = -1;
    w_last_cycle = -1;
    rd_end.delete();
  endfunction

  // R beats per cycle between the first and last R beat since reset_stats().
  function real read_beats_per_cycle();
    if (r_first_cycle < 0 || r_last_cycle <= r_first_cycle) return 0.0;
    return real'(n_r_beats) / real'(r_last_cycle - r_first_cycle + 1);
  endfunction

  // W beats per cycle between the first and last W beat since reset_stats().
  function real write_beats_per_cycle();
    if (w_first_cycle < 0 || w_last_cycle <= w_first_cycle) return 0.0;
    return real'(n_w_beats) / real'(w_last_cycle - w_first_cycle + 1);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Memory access for tests and the reference model
  // -------------------------------------------------------------------------------------------
  static function bit [7:0] read_byte(bit [39:0] a);
    if (mem.exists(a)) return mem[a];
    return axl_dv_init_byte(a);
  endfunction

  static function void write_byte(bit [39:0] a, bit [7:0] d);
    mem[a] = d;
  endfunction

  // Copies every written byte into m (unwritten bytes are axl_dv_init_byte).
  static function void snapshot(ref bit [7:0] m[bit [39:0]]);
    m = mem;
  endfunction

  static function void clear_mem();
    mem.delete();
    poison.delete();
  endfunction

  // Poison of the 64-bit word holding `a` (word granular: the low address bits are not used).
  /* verilator lint_off UNUSEDSIGNAL */
  static function bit is_poisoned(bit [39:0] a);
    return poison.exists(a[39:3]);
  endfunction

  static function void set_poison(bit [39:0] a, bit p);
    if (p) poison[a[39:3]] = 1'b1;
    else if (poison.exists(a[39:3])) poison.delete(a[39:3]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  static function void poisoned_words(ref bit [36:0] q[$]);
    q.delete();
    foreach (poison[w]) q.push_back(w);
  endfunction

  // Response that the injected errors give to a burst of t (rate-based errors excluded).
  function axl_pkg::axl_resp_e range_resp(axl_axi_txn t, bit is_read);
    bit [39:0] lo;
    bit [39:0] hi;
    if (t.burst == axl_pkg::AXL_BURST_WRAP) lo = t.wrap_boundary();
    else lo = t.aligned_addr();
    hi = lo + 40'(t.total_bytes()) - 40'd1;
    foreach (err_ranges[i]) begin
      if ((is_read ? err_ranges[i].rd : err_ranges[i].wr) && lo <= err_ranges[i].hi &&
          hi >= err_ranges[i].lo) begin
        return err_ranges[i].resp;
      end
    end
    return axl_pkg::AXL_RESP_OKAY;
  endfunction

  // Pending work, for the end-of-test check.
  function bit idle();
    return rd_list.size() == 0 && aw_wait.size() == 0 && b_list.size() == 0 &&
        w_done_cycle.size() == 0 && w_cur_data.size() == 0;
  endfunction

  // Reports what is left over at the end of a test (W data without AW, unanswered requests).
  function void check_idle();
    if (w_done_cycle.size() > 0 || w_cur_data.size() > 0) begin
      $error("axl_dram_model[%0d]: %0d W bursts (and %0d beats) received without AW", idx,
             w_done_cycle.size(), w_cur_data.size());
    end
    if (aw_wait.size() > 0) begin
      $error("axl_dram_model[%0d]: %0d AWs still waiting for W data", idx, aw_wait.size());
    end
    if (rd_list.size() > 0 || b_list.size() > 0) begin
      $error("axl_dram_model[%0d]: %0d reads and %0d writes not answered", idx, rd_list.size(),
             b_list.size());
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Main loop
  // -------------------------------------------------------------------------------------------
  task run();
    drive_idle();
    forever begin
      @(vif.sub_cb);
      cycle++;
      if (vif.sub_cb.rst_n !== 1'b1) begin
        clear_state();
        drive_idle();
      end else begin
        retire_ar();
        retire_aw();
        retire_w();
        retire_r();
        retire_b();
        check_orphans();
        drive_r();
        drive_b();
        drive_ready();
      end
    end
  endtask

  protected function void flag(string msg);
    n_errors++;
    $error("axl_dram_model[%0d]: %s", idx, msg);
  endfunction

  // Checks the attributes of a received burst against the AXI rules and the subset in use.
  protected function void check_attrs(axl_axi_txn t, string ch);
    string why;
    if (!t.is_legal(bus_bytes, why)) flag($sformatf("%s %s: %s", ch, t.sprint(), why));
    if (strict_subset && t.lock) flag($sformatf("%s %s: exclusive access", ch, t.sprint()));
    if (strict_subset && t.atop != 6'd0) flag($sformatf("%s %s: atomic", ch, t.sprint()));
  endfunction

  protected function int pick_lat();
    int l;
    l = axl_dv_urange(lat_min, lat_max);
    return (l < 1) ? 0 : l - 1;
  endfunction

  protected function axl_pkg::axl_resp_e inject(axl_axi_txn t, bit is_read);
    axl_pkg::axl_resp_e r;
    r = range_resp(t, is_read);
    if (r == axl_pkg::AXL_RESP_OKAY && err_ppm > 0 && $urandom_range(999999, 0) < 32'(err_ppm))
      r = err_resp;
    if (r != axl_pkg::AXL_RESP_OKAY) begin
      err_log.push_back(t);
    end
    return r;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Read side
  // -------------------------------------------------------------------------------------------
  protected function void retire_ar();
    axl_axi_txn t;
    bit [15:0] lanes;
    bit [1:0] user[$];
    axl_pkg::axl_resp_e resp;
    if (!(ar_rdy && vif.sub_cb.ar_valid === 1'b1)) return;
    t = new();
    t.kind = AXL_TXN_READ;
    t.port = idx;
    t.bus_bytes = bus_bytes;
    t.id = vif.sub_cb.ar_id;
    t.addr = vif.sub_cb.ar_addr;
    t.len = vif.sub_cb.ar_len;
    t.size = vif.sub_cb.ar_size;
    t.burst = axl_pkg::axl_burst_e'(vif.sub_cb.ar_burst);
    t.lock = vif.sub_cb.ar_lock;
    t.cache = vif.sub_cb.ar_cache;
    t.prot = vif.sub_cb.ar_prot;
    t.qos = vif.sub_cb.ar_qos;
    t.user = vif.sub_cb.ar_user;
    t.atop = '0;
    if ($isunknown(
            {
              vif.sub_cb.ar_id,
              vif.sub_cb.ar_addr,
              vif.sub_cb.ar_len,
              vif.sub_cb.ar_size,
              vif.sub_cb.ar_burst,
              vif.sub_cb.ar_lock
            }
        )) begin
      flag("AR with unknown attributes");
    end
    check_attrs(t, "AR");
    t.clear_response();
    t.t_addr = cycle;
    t.t_ready = cycle + longint'(pick_lat());
    resp = inject(t, 1'b1);
    t.rdata = new[t.beats()];
    t.rresp = new[t.beats()];
    user.delete();
    for (int i = 0; i < int'(t.beats()); i++) begin
      t.rdata[i] = {$urandom(), $urandom(), $urandom(), $urandom()};
      t.rresp[i] = resp;
      user.push_back(2'b00);
      if (resp != axl_pkg::AXL_RESP_OKAY) continue;
      lanes = t.beat_lanes(i, bus_bytes);
      for (int b = 0; b < bus_bytes; b++) begin
        if (lanes[b]) begin
          t.rdata[i][8*b+:8] = read_byte(t.lane_addr(i, b, bus_bytes));
          if (is_poisoned(t.lane_addr(i, b, bus_bytes))) user[i][b/8] = 1'b1;
        end
      end
    end
    n_reads++;
    rd_list.push_back(t);
    rd_user.push_back(user);
  endfunction

  protected function void retire_r();
    axl_axi_txn t;
    if (!(r_act && vif.sub_cb.r_ready === 1'b1)) begin
      if (r_act) begin
        r_stall++;
        if (r_stall == stall_cycles) flag($sformatf("R not taken for %0d cycles", r_stall));
      end
      return;
    end
    t = r_sel;
    r_act = 1'b0;
    r_stall = 0;
    n_r_beats++;
    if (r_first_cycle < 0) r_first_cycle = cycle;
    r_last_cycle = cycle;
    t.r_count++;
    if (t.r_count == t.beats()) begin
      t.done = 1'b1;
      note_rd_end(t);
      foreach (rd_list[i]) begin
        if (rd_list[i] == t) begin
          rd_list.delete(i);
          rd_user.delete(i);
          break;
        end
      end
      if (r_cur == t) r_cur = null;
    end else if (!interleave || !reorder) begin
      r_cur = t;
    end
  endfunction

  // Records `cycle` as the refill end of every line that the read burst `t` covers.
  protected function void note_rd_end(axl_axi_txn t);
    bit [39:0] lo;
    line_t l;
    line_t l_hi;
    if (t.burst == axl_pkg::AXL_BURST_WRAP) lo = t.wrap_boundary();
    else lo = t.aligned_addr();
    l = lo[39:axl_pkg::OffW];
    l_hi = line_t'((lo + 40'(t.total_bytes()) - 40'd1) >> axl_pkg::OffW);
    forever begin
      rd_end[l] = cycle;
      if (l == l_hi) break;
      l++;
    end
  endfunction

  // Chooses the next R beat: the oldest read of its ID whose latency has passed; among IDs, the
  // oldest unless reorder is set. Without interleaving a started burst runs to its last beat.
  protected function axl_axi_txn choose_read();
    bit [NumIds-1:0] seen;
    axl_axi_txn cand[$];
    seen = '0;
    if (r_cur != null) return r_cur;
    foreach (rd_list[i]) begin
      if (!seen[rd_list[i].id]) begin
        seen[rd_list[i].id] = 1'b1;
        if (rd_list[i].t_ready <= cycle) begin
          cand.push_back(rd_list[i]);
          if (!reorder) break;
        end else if (!reorder) begin
          break;
        end
      end
    end
    if (cand.size() == 0) return null;
    return cand[axl_dv_urange(0, cand.size()-1)];
  endfunction

  // RUSER of beat `i` of the read `t`.
  protected function bit [1:0] beat_user(axl_axi_txn t, int i);
    foreach (rd_list[k]) if (rd_list[k] == t) return rd_user[k][i];
    return 2'b00;
  endfunction

  protected function void drive_r();
    axl_axi_txn t;
    int i;
    if (!r_act) begin
      t = choose_read();
      if (t != null && !axl_dv_chance(r_gap_pct)) begin
        r_sel = t;
        r_act = 1'b1;
      end
    end
    vif.sub_cb.r_valid <= r_act;
    if (r_act) begin
      i = int'(r_sel.r_count);
      vif.sub_cb.r_id   <= r_sel.id;
      vif.sub_cb.r_data <= r_sel.rdata[i];
      vif.sub_cb.r_resp <= r_sel.rresp[i];
      vif.sub_cb.r_last <= (i == int'(r_sel.len));
      vif.sub_cb.r_user <= beat_user(r_sel, i);
    end else begin
      vif.sub_cb.r_id   <= 6'($urandom());
      vif.sub_cb.r_data <= {$urandom(), $urandom(), $urandom(), $urandom()};
      vif.sub_cb.r_resp <= 2'($urandom());
      vif.sub_cb.r_last <= 1'($urandom());
      vif.sub_cb.r_user <= '0;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Write side
  // -------------------------------------------------------------------------------------------
  protected function void retire_aw();
    axl_axi_txn t;
    if (!(aw_rdy && vif.sub_cb.aw_valid === 1'b1)) return;
    t = new();
    t.kind = AXL_TXN_WRITE;
    t.port = idx;
    t.bus_bytes = bus_bytes;
    t.id = vif.sub_cb.aw_id;
    t.addr = vif.sub_cb.aw_addr;
    t.len = vif.sub_cb.aw_len;
    t.size = vif.sub_cb.aw_size;
    t.burst = axl_pkg::axl_burst_e'(vif.sub_cb.aw_burst);
    t.lock = vif.sub_cb.aw_lock;
    t.cache = vif.sub_cb.aw_cache;
    t.prot = vif.sub_cb.aw_prot;
    t.qos = vif.sub_cb.aw_qos;
    t.user = vif.sub_cb.aw_user;
    t.atop = vif.sub_cb.aw_atop;
    if ($isunknown(
            {
              vif.sub_cb.aw_id,
              vif.sub_cb.aw_addr,
              vif.sub_cb.aw_len,
              vif.sub_cb.aw_size,
              vif.sub_cb.aw_burst,
              vif.sub_cb.aw_lock,
              vif.sub_cb.aw_atop
            }
        )) begin
      flag("AW with unknown attributes");
    end
    check_attrs(t, "AW");
    t.clear_response();
    t.t_addr = cycle;
    n_writes++;
    aw_wait.push_back(t);
    match_w();
  endfunction

  protected function void retire_w();
    int k;
    axl_axi_txn owner;
    logic [15:0] strb;
    if (!(w_rdy && vif.sub_cb.w_valid === 1'b1)) return;
    strb = 16'(vif.sub_cb.w_strb);
    if (bus_bytes < 16) strb &= ~(16'hFFFF << bus_bytes);
    if ($isunknown(strb) || $isunknown(vif.sub_cb.w_last)) flag("W with unknown strobe or last");
    for (int b = 0; b < bus_bytes; b++) begin
      if (strb[b] === 1'b1 && $isunknown(vif.sub_cb.w_data[8*b+:8])) begin
        flag($sformatf("W beat with unknown data in strobed lane %0d", b));
        break;
      end
    end
    n_w_beats++;
    if (w_first_cycle < 0) w_first_cycle = cycle;
    w_last_cycle = cycle;
    // The burst being received belongs to the AW after those already matched by complete
    // bursts waiting in w_done; when that AW is known, WLAST is checked beat by beat.
    k = w_done_cycle.size();
    owner = (aw_wait.size() > k) ? aw_wait[k] : null;
    if (owner != null) begin
      if (w_cur_data.size() == int'(owner.len) && vif.sub_cb.w_last !== 1'b1) begin
        flag($sformatf("W beat %0d of %s without WLAST", w_cur_data.size() + 1, owner.sprint()));
      end
      if (w_cur_data.size() < int'(owner.len) && vif.sub_cb.w_last === 1'b1) begin
        flag($sformatf("WLAST on beat %0d of %s", w_cur_data.size() + 1, owner.sprint()));
      end
    end
    w_cur_data.push_back(128'(vif.sub_cb.w_data));
    w_cur_strb.push_back(strb);
    w_cur_user.push_back(2'(vif.sub_cb.w_user));
    if ($isunknown(vif.sub_cb.w_user)) flag("W beat with unknown WUSER (poison)");
    if (vif.sub_cb.w_last === 1'b1) begin
      w_done_data.push_back(w_cur_data);
      w_done_strb.push_back(w_cur_strb);
      w_done_user.push_back(w_cur_user);
      w_done_cycle.push_back(cycle);
      w_cur_data.delete();
      w_cur_strb.delete();
      w_cur_user.delete();
      match_w();
    end
  endfunction

  // Pairs complete W bursts with AWs in order, checks them and queues the write for B.
  protected function void match_w();
    axl_axi_txn t;
    bit [15:0] lanes;
    int n;
    while (aw_wait.size() > 0 && w_done_cycle.size() > 0) begin
      t = aw_wait.pop_front();
      n = w_done_data[0].size();
      if (n != int'(t.beats())) begin
        flag($sformatf("%s received %0d W beats, AWLEN+1 = %0d", t.sprint(), n, t.beats()));
      end
      t.wdata = new[n];
      t.wstrb = new[n];
      w_user_of.push_back(w_done_user[0]);
      w_user_txn.push_back(t);
      for (int i = 0; i < n; i++) begin
        t.wdata[i] = w_done_data[0][i];
        t.wstrb[i] = w_done_strb[0][i];
        lanes = t.beat_lanes(i, bus_bytes);
        if ((t.wstrb[i] & ~lanes) != 16'h0) begin
          flag($sformatf("%s beat %0d strobes %h outside lanes %h", t.sprint(), i, t.wstrb[i], lanes
               ));
        end
      end
      t.t_first = w_done_cycle[0];
      void'(w_done_data.pop_front());
      void'(w_done_strb.pop_front());
      void'(w_done_user.pop_front());
      void'(w_done_cycle.pop_front());
      t.w_sent  = 1'b1;
      t.t_ready = cycle + longint'(pick_lat());
      t.bresp   = inject(t, 1'b0);
      b_list.push_back(t);
    end
  endfunction

  // Applies a write to memory under its strobes (only inside each beat's lanes).
  // Poison per 64-bit granule: set by a poisoned beat that writes any byte of it, cleared by a
  // clean beat that writes all eight.
  protected function void commit(axl_axi_txn t);
    bit   [15:0] lanes;
    logic [ 1:0] user  [$];
    user.delete();
    foreach (w_user_txn[k]) begin
      if (w_user_txn[k] == t) begin
        user = w_user_of[k];
        w_user_txn.delete(k);
        w_user_of.delete(k);
        break;
      end
    end
    for (int i = 0; i < t.wdata.size() && i < int'(t.beats()); i++) begin
      lanes = t.beat_lanes(i, bus_bytes) & t.wstrb[i];
      for (int b = 0; b < bus_bytes; b++) begin
        if (lanes[b]) write_byte(t.lane_addr(i, b, bus_bytes), t.wdata[i][8*b+:8]);
      end
      for (int g = 0; g < bus_bytes / 8; g++) begin
        if (i < user.size() && user[i][g] === 1'b1 && lanes[8*g+:8] != 8'h00) begin
          set_poison(t.lane_addr(i, 8 * g, bus_bytes), 1'b1);
        end else if (lanes[8*g+:8] == 8'hff) begin
          set_poison(t.lane_addr(i, 8 * g, bus_bytes), 1'b0);
        end
      end
    end
  endfunction

  // A write answered with an error changes nothing; its poison record is dropped.
  protected function void drop_user(axl_axi_txn t);
    foreach (w_user_txn[k]) begin
      if (w_user_txn[k] == t) begin
        w_user_txn.delete(k);
        w_user_of.delete(k);
        return;
      end
    end
  endfunction

  protected function void retire_b();
    if (!(b_act && vif.sub_cb.b_ready === 1'b1)) begin
      if (b_act) begin
        b_stall++;
        if (b_stall == stall_cycles) flag($sformatf("B not taken for %0d cycles", b_stall));
      end
      return;
    end
    b_act = 1'b0;
    b_stall = 0;
    b_sel.done = 1'b1;
    foreach (b_list[i]) begin
      if (b_list[i] == b_sel) begin
        b_list.delete(i);
        break;
      end
    end
  endfunction

  protected function axl_axi_txn choose_write();
    bit [NumIds-1:0] seen;
    axl_axi_txn cand[$];
    seen = '0;
    foreach (b_list[i]) begin
      if (!seen[b_list[i].id]) begin
        seen[b_list[i].id] = 1'b1;
        if (b_list[i].t_ready <= cycle) begin
          cand.push_back(b_list[i]);
          if (!reorder) break;
        end else if (!reorder) begin
          break;
        end
      end
    end
    if (cand.size() == 0) return null;
    return cand[axl_dv_urange(0, cand.size()-1)];
  endfunction

  protected function void drive_b();
    axl_axi_txn t;
    if (!b_act) begin
      t = choose_write();
      if (t != null && !axl_dv_chance(b_gap_pct)) begin
        b_sel = t;
        b_act = 1'b1;
        // The write becomes visible when its response is presented.
        if (t.bresp == axl_pkg::AXL_RESP_OKAY) commit(t);
        else drop_user(t);
        t.b_seen = 1'b1;
      end
    end
    vif.sub_cb.b_valid <= b_act;
    if (b_act) begin
      vif.sub_cb.b_id   <= b_sel.id;
      vif.sub_cb.b_resp <= b_sel.bresp;
    end else begin
      vif.sub_cb.b_id   <= 6'($urandom());
      vif.sub_cb.b_resp <= 2'($urandom());
    end
  endfunction

  protected function void check_orphans();
    if (w_done_cycle.size() > 0 && cycle - w_done_cycle[0] == longint'(w_orphan_cycles)) begin
      flag($sformatf("W burst received %0d cycles ago without an AW", w_orphan_cycles));
    end
  endfunction

  protected function void drive_ready();
    ar_rdy = rd_list.size() < max_rd && axl_dv_chance(ar_ready_pct);
    aw_rdy = (aw_wait.size() + b_list.size()) < max_wr && axl_dv_chance(aw_ready_pct);
    w_rdy  = w_done_cycle.size() < max_w_ahead && axl_dv_chance(w_ready_pct);
    vif.sub_cb.ar_ready <= ar_rdy;
    vif.sub_cb.aw_ready <= aw_rdy;
    vif.sub_cb.w_ready  <= w_rdy;
  endfunction

  protected function void drive_idle();
    ar_rdy = 1'b0;
    aw_rdy = 1'b0;
    w_rdy  = 1'b0;
    vif.sub_cb.ar_ready <= 1'b0;
    vif.sub_cb.aw_ready <= 1'b0;
    vif.sub_cb.w_ready <= 1'b0;
    vif.sub_cb.r_valid <= 1'b0;
    vif.sub_cb.b_valid <= 1'b0;
    vif.sub_cb.r_id <= '0;
    vif.sub_cb.r_data <= '0;
    vif.sub_cb.r_resp <= '0;
    vif.sub_cb.r_last <= '0;
    vif.sub_cb.r_user <= '0;
    vif.sub_cb.b_id <= '0;
    vif.sub_cb.b_resp <= '0;
  endfunction

  // A reset drops every request in flight; memory keeps its content.
  protected function void clear_state();
    rd_list.delete();
    rd_user.delete();
    r_cur   = null;
    r_sel   = null;
    r_act   = 1'b0;
    r_stall = 0;
    aw_wait.delete();
    w_cur_data.delete();
    w_cur_strb.delete();
    w_cur_user.delete();
    w_done_data.delete();
    w_done_strb.delete();
    w_done_user.delete();
    w_done_cycle.delete();
    w_user_of.delete();
    w_user_txn.delete();
    b_list.delete();
    b_act   = 1'b0;
    b_sel   = null;
    b_stall = 0;
  endfunction

endclass
