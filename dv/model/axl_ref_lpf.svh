// Reference model of one list prefetch engine (doc/lpf.rst), written from the specification.
//
// The model holds what software and the bench can see of an engine: state, mode, buffer
// select, flags, positions, counts, refusal and error; the list replayed (decoded from the
// list memory as the reader rules state), the match pointer m and the entries the design has
// prefetched; the record line being filled and the list writes it owes, in order.
//
// Commands (cmd) and events (event) change it as the specification says. The design's list
// reads, list writes and prefetches are checked against it (check_read, check_write,
// check_prefetch), each returning "" or the reason of a mismatch. What the specification leaves
// to timing (when a line is read, when a prefetch leaves) is checked as a bound: a prefetch is
// of an entry after the last one prefetched, below m + depth, in list order, never of an
// entry skipped by a match or past the end of the list; pending() says how many entries the
// engine may still prefetch, for the checks at quiet points.
//
// Transitional states (PAUSING, STOPPING) are not modelled as states: the model moves to the
// final state at the command, and the bench compares the status only at quiet points.
class axl_ref_lpf;

  typedef bit [33:0] line_t;
  typedef bit [511:0] data_t;
  typedef bit [23:0] val_t;

  // One entry of the list replayed: value, line, and its place in the list buffer.
  typedef struct {
    val_t        val;
    line_t       line;
    int unsigned n;     // list line
    int unsigned slot;  // entry index within the line
  } entry_t;

  // Strobes the design must give at E2 for one event of this engine.
  typedef struct {
    bit rec;
    bit match;
    bit match_miss;
    bit pf_useful;
    bit pf_late;
  } e2_t;

  // A list line the recorder owes: index and content.
  typedef struct {
    int unsigned n;  // list line
    line_t       l;  // its line address
    data_t       d;
  } wr_t;

  // Configuration of the unit around the engine
  int unsigned num_ports;
  int unsigned cache_bytes;  // scratchpad window size
  bit [39:0] spm_base;
  int unsigned spm_num_ways;
  int unsigned bank_w;  // bank-select width b
  int unsigned set_w;  // set-index width s

  // Configuration and visible state of the engine
  axl_lpf_pkg::axl_lpf_cfg_t cfg;
  axl_lpf_pkg::axl_lpf_state_e state;
  axl_lpf_pkg::axl_lpf_mode_e mode;
  bit sel;
  bit play_end;
  bit rec_ovf;
  int unsigned rec_line;
  int unsigned rec_count;
  axl_lpf_pkg::axl_lpf_refuse_e refused;
  axl_lpf_pkg::axl_lpf_err_e err;
  line_t err_line;

  // Replay
  entry_t list[$];  // entries from the start position to the end of the list
  int unsigned list_lines;  // lines of the list from the start line (end line included)
  int unsigned rd_first;  // first list line the reader reads in this run
  int unsigned rd_next;  // next list line the design may read
  bit fmt_err;  // the list holds a bad header, in line fmt_n
  int unsigned fmt_n;
  int unsigned m;  // match pointer (index into list[])
  int last_iss;  // last entry prefetched, -1 for none
  bit [2:0] last_part;  // partition of the last matched event
  bit issued[int unsigned];  // entries prefetched in this run

  // Record
  val_t open[$];  // entries of the open record line
  wr_t wr_exp[$];  // list writes owed, in order

  // Event outcome counters of the run since START or RESTORE (for the figures)
  int unsigned n_match;
  int unsigned n_match_miss;
  int unsigned n_rec;
  int unsigned n_useful;
  int unsigned n_late;

  function new(int unsigned ports, int unsigned bytes, int unsigned b, int unsigned s);
    num_ports = ports;
    cache_bytes = bytes;
    bank_w = b;
    set_w = s;
    cfg = '0;
    reset();
  endfunction

  // Reset: every engine IDLE, sel 0, every count and flag zero (specification, "Reset").
  function void reset();
    state = axl_lpf_pkg::LPF_ST_IDLE;
    mode = axl_lpf_pkg::LPF_MODE_RECORD;
    sel = 1'b0;
    play_end = 1'b0;
    rec_ovf = 1'b0;
    rec_line = 0;
    rec_count = 0;
    refused = axl_lpf_pkg::LPF_REF_NONE;
    err = axl_lpf_pkg::LPF_ERR_NONE;
    err_line = '0;
    list.delete();
    list_lines = 0;
    rd_first = 0;
    rd_next = 0;
    fmt_err = 1'b0;
    fmt_n = 0;
    m = 0;
    last_iss = -1;
    last_part = '0;
    issued.delete();
    open.delete();
    wr_exp.delete();
  endfunction

  // -------------------------------------------------------------------------------------------
  // Address arithmetic
  // -------------------------------------------------------------------------------------------
  function bit [39:0] buf_base(bit s);
    return cfg.lbuf[s].base;
  endfunction

  function int unsigned buf_len(bit s);
    return 32'(cfg.lbuf[s].len);
  endfunction

  function line_t buf_line(bit s, int unsigned n);
    return line_t'(cfg.lbuf[s].base >> 6) + line_t'(n);
  endfunction

  function bit in_spm(line_t l);
    bit [39:0] a;
    a = {l, 6'd0};
    return (a >= spm_base) && ((a - spm_base) < 40'(cache_bytes));
  endfunction

  // Scratchpad slot of a line in the window (architecture, "Scratchpad window").
  function int unsigned spm_slot(line_t l);
    line_t o;
    o = l - line_t'(spm_base >> 6);
    return 32'((o >> (bank_w + set_w)) & 34'hf);
  endfunction

  function bit spm_slot_bad(line_t l);
    return in_spm(l) && (spm_slot(l) >= spm_num_ways);
  endfunction

  // Entry value of a line and the line of an entry value.
  function val_t val_of(line_t l);
    return val_t'(l - line_t'({cfg.win_lo, 6'd0}));
  endfunction

  function line_t line_of(val_t v);
    return line_t'({cfg.win_lo, 6'd0}) + line_t'(v);
  endfunction

  function bit in_window(line_t l);
    bit [27:0] pg;
    pg = l[33:6];
    return (pg >= cfg.win_lo) && (pg <= cfg.win_hi);
  endfunction

  function int unsigned depth();
    return (32'(cfg.depth) > axl_lpf_pkg::MaxDepth) ? axl_lpf_pkg::MaxDepth : 32'(cfg.depth);
  endfunction

  function bit rec_mode();
    return (mode == axl_lpf_pkg::LPF_MODE_RECORD) || (mode == axl_lpf_pkg::LPF_MODE_REPLAY_RECORD);
  endfunction

  function bit play_mode();
    return (mode == axl_lpf_pkg::LPF_MODE_REPLAY) || (mode == axl_lpf_pkg::LPF_MODE_REPLAY_RECORD);
  endfunction

  // Buffer recorded into.
  function bit rec_sel();
    return (mode == axl_lpf_pkg::LPF_MODE_REPLAY_RECORD) ? !sel : sel;
  endfunction

  // -------------------------------------------------------------------------------------------
  // List format
  // -------------------------------------------------------------------------------------------
  // A list line: entries v[0..count-1] at bytes 3i..3i+2, header byte 63 {end, 2'b0, count}.
  function data_t pack(val_t v[$], bit with_end);
    data_t d;
    d = '0;
    foreach (v[i]) d[i*24+:24] = v[i];
    d[63*8+:5] = 5'(v.size());
    d[63*8+7]  = with_end;
    return d;
  endfunction

  // Decodes the list of buffer s from line n0, skipping the first `skip` entries of that line,
  // under the reader rules: the list ends after the first line with end, or after line len-1; a
  // count above 21, or 0 without end, is a format error (the entries before it stay).
  function void load(axl_ref_lpf_mem mem, bit s, int unsigned n0, int unsigned skip);
    data_t d;
    int unsigned cnt;
    bit e;
    list.delete();
    fmt_err = 1'b0;
    list_lines = 0;
    for (int unsigned n = n0; n < buf_len(s); n++) begin
      d   = mem.peek(buf_line(s, n));
      cnt = 32'(d[63*8+:5]);
      e   = d[63*8+7];
      list_lines++;
      if (cnt > axl_lpf_pkg::EntriesPerLine || (cnt == 0 && !e)) begin
        fmt_err = 1'b1;
        fmt_n   = n;
        break;
      end
      for (int unsigned i = ((n == n0) ? skip : 0); i < cnt; i++) begin
        list.push_back('{d[i*24+:24], line_of(d[i*24+:24]), n, i});
      end
      if (e) break;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Commands
  // -------------------------------------------------------------------------------------------
  // Configuration checks of START and RESTORE, in the specification's order of reporting.
  function axl_lpf_pkg::axl_lpf_refuse_e check_cfg(axl_lpf_pkg::axl_lpf_cmd_t c);
    bit use_b[2];
    bit rb;
    axl_lpf_pkg::axl_lpf_mode_e md;
    bit s;
    md = c.mode;
    s  = c.sel;
    rb = (md == axl_lpf_pkg::LPF_MODE_RECORD) ? s : !s;  // buffer recorded into
    if (md == axl_lpf_pkg::LPF_MODE_RSVD) return axl_lpf_pkg::LPF_REF_MODE;
    if (32'(cfg.port) >= num_ports) return axl_lpf_pkg::LPF_REF_PORT;
    if (cfg.win_hi < cfg.win_lo || 32'(cfg.win_hi - cfg.win_lo) >= axl_lpf_pkg::WinMaxPages) begin
      return axl_lpf_pkg::LPF_REF_WINDOW;
    end
    use_b[0] = 1'b0;
    use_b[1] = 1'b0;
    use_b[s] = 1'b1;
    if (md == axl_lpf_pkg::LPF_MODE_REPLAY_RECORD) use_b[!s] = 1'b1;
    for (int b = 0; b < 2; b++) begin
      if (use_b[b] && cfg.lbuf[b].len == 0) return axl_lpf_pkg::LPF_REF_LEN;
    end
    // RESTORE: the positions must lie inside the buffers.
    if (c.op == axl_lpf_pkg::LPF_CMD_RESTORE) begin
      if (md != axl_lpf_pkg::LPF_MODE_RECORD && c.play_line >= cfg.lbuf[s].len) begin
        return axl_lpf_pkg::LPF_REF_LEN;
      end
      if (md != axl_lpf_pkg::LPF_MODE_REPLAY && c.rec_line > cfg.lbuf[rb].len) begin
        return axl_lpf_pkg::LPF_REF_LEN;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (use_b[b] && cfg.lbuf[b].base[5:0] != 0) return axl_lpf_pkg::LPF_REF_ALIGN;
    end
    for (int b = 0; b < 2; b++) begin
      if (use_b[b]) begin
        if (41'(cfg.lbuf[b].base) + 41'(64 * (32'(cfg.lbuf[b].len) - 1)) > 41'h0ff_ffff_ffc0) begin
          return axl_lpf_pkg::LPF_REF_SPAN;
        end
        if (in_spm(buf_line(b[0], 0)) != in_spm(buf_line(b[0], buf_len(b[0]) - 1))) begin
          return axl_lpf_pkg::LPF_REF_SPAN;
        end
      end
    end
    return axl_lpf_pkg::LPF_REF_NONE;
  endfunction

  // Starts the replay part of a run from (n0, skip).
  function void start_play(axl_ref_lpf_mem mem, int unsigned n0, int unsigned skip);
    n_match = 0;
    n_match_miss = 0;
    n_useful = 0;
    n_late = 0;
    issued.delete();
    m = 0;
    last_iss = -1;
    last_part = '0;
    rd_first = n0;
    rd_next = n0;
    if (play_mode()) load(mem, sel, n0, skip);
    else list.delete();
    play_end = play_mode() && !fmt_err && list.size() == 0 && list_lines != 0;
  endfunction

  // One command, as taken in the cycle after its strobe. Returns 1 when taken.
  function bit cmd(axl_lpf_pkg::axl_lpf_cmd_t c, axl_ref_lpf_mem mem);
    axl_lpf_pkg::axl_lpf_refuse_e r;
    r = axl_lpf_pkg::LPF_REF_NONE;
    case (c.op)
      axl_lpf_pkg::LPF_CMD_START, axl_lpf_pkg::LPF_CMD_RESTORE: begin
        if (!(state inside {axl_lpf_pkg::LPF_ST_IDLE, axl_lpf_pkg::LPF_ST_ERROR}) &&
            !(c.op == axl_lpf_pkg::LPF_CMD_RESTORE && state == axl_lpf_pkg::LPF_ST_PAUSED)) begin
          r = axl_lpf_pkg::LPF_REF_STATE;
        end else begin
          r = check_cfg(c);
        end
      end
      axl_lpf_pkg::LPF_CMD_STOP: begin
        if (!(state inside {axl_lpf_pkg::LPF_ST_RUN, axl_lpf_pkg::LPF_ST_PAUSED,
                            axl_lpf_pkg::LPF_ST_IDLE})) begin
          r = axl_lpf_pkg::LPF_REF_STATE;
        end
      end
      axl_lpf_pkg::LPF_CMD_PAUSE: begin
        if (state != axl_lpf_pkg::LPF_ST_RUN) r = axl_lpf_pkg::LPF_REF_STATE;
      end
      axl_lpf_pkg::LPF_CMD_RESUME: begin
        if (state != axl_lpf_pkg::LPF_ST_PAUSED) r = axl_lpf_pkg::LPF_REF_STATE;
      end
      default: return 1'b0;
    endcase
    refused = r;
    if (r != axl_lpf_pkg::LPF_REF_NONE) return 1'b0;
    case (c.op)
      axl_lpf_pkg::LPF_CMD_START: begin
        mode = c.mode;
        sel = c.sel;
        rec_line = 0;
        rec_count = 0;
        rec_ovf = 1'b0;
        err = axl_lpf_pkg::LPF_ERR_NONE;
        open.delete();
        state = axl_lpf_pkg::LPF_ST_RUN;
        start_play(mem, 0, 0);
      end
      axl_lpf_pkg::LPF_CMD_RESTORE: begin
        mode = c.mode;
        sel = c.sel;
        rec_line = 32'(c.rec_line);
        rec_count = 0;
        rec_ovf = 1'b0;
        err = axl_lpf_pkg::LPF_ERR_NONE;
        open.delete();
        state = axl_lpf_pkg::LPF_ST_PAUSED;
        start_play(mem, 32'(c.play_line), 32'(c.play_slot));
      end
      axl_lpf_pkg::LPF_CMD_STOP: begin
        if (state != axl_lpf_pkg::LPF_ST_IDLE) begin
          if (rec_mode()) close_line(1'b1);
          if (mode == axl_lpf_pkg::LPF_MODE_REPLAY_RECORD) sel = !sel;
          state = axl_lpf_pkg::LPF_ST_IDLE;
        end
      end
      axl_lpf_pkg::LPF_CMD_PAUSE: begin
        if (rec_mode() && open.size() != 0) close_line(1'b0);
        state = axl_lpf_pkg::LPF_ST_PAUSED;
      end
      axl_lpf_pkg::LPF_CMD_RESUME: state = axl_lpf_pkg::LPF_ST_RUN;
      default: ;
    endcase
    return 1'b1;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Record
  // -------------------------------------------------------------------------------------------
  // Closes the open line: a full line, a pause (without end unless it is line len-1) or a stop
  // (with end; the empty end line when nothing is open). Nothing after an overflow or once len
  // lines are written.
  function void close_line(bit at_stop);
    int unsigned len;
    len = buf_len(rec_sel());
    if (rec_ovf || rec_line >= len) begin
      open.delete();
      return;
    end
    if (open.size() == 0 && !at_stop) return;
    wr_exp.push_back('{rec_line, buf_line(rec_sel(), rec_line),
                     pack(open, at_stop || rec_line == len - 1)});
    rec_line++;
    open.delete();
  endfunction

  function void record(val_t v);
    if (rec_ovf) return;
    if (rec_line >= buf_len(rec_sel())) begin
      rec_ovf = 1'b1;
      return;
    end
    open.push_back(v);
    if (rec_count < (1 << 24) - 1) rec_count++;
    n_rec++;
    if (open.size() == axl_lpf_pkg::EntriesPerLine) close_line(1'b0);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------------------------
  function bit belongs(axl_lpf_pkg::axl_lpf_event_t ev);
    if (ev.pf.kind == axl_pkg::AXL_PFE_RSVD) return 1'b0;
    if (ev.pf.pf_hint != axl_lpf_pkg::LpfHint) return 1'b0;
    if (32'(ev.src) >= num_ports || ev.src != axl_pkg::axl_src_e'(cfg.port)) return 1'b0;
    if (cfg.part_en && ev.pf.part != cfg.part) return 1'b0;
    return in_window(ev.pf.line);
  endfunction

  // An event of the engine at E2 (the bench calls it for every event, in the order the engine
  // takes them); returns the strobes the design must give.
  function e2_t on_event(axl_lpf_pkg::axl_lpf_event_t ev);
    e2_t  o;
    val_t v;
    int   k;
    o = '{0, 0, 0, 0, 0};
    if (state != axl_lpf_pkg::LPF_ST_RUN || !belongs(ev)) return o;
    v = val_of(ev.pf.line);
    if (rec_mode() && !ev.write && !rec_ovf) begin
      record(v);
      o.rec = !rec_ovf;
    end
    if (!play_mode()) return o;
    k = -1;
    for (int unsigned j = 0; j < axl_lpf_pkg::MatchWindow && m + j < list.size(); j++) begin
      if (list[m+j].val == v) begin
        k = int'(j);
        break;
      end
    end
    if (k < 0) begin
      o.match_miss = 1'b1;
      n_match_miss++;
      return o;
    end
    o.match = 1'b1;
    n_match++;
    if (issued.exists(m + 32'(k))) begin
      o.pf_useful = (ev.pf.kind == axl_pkg::AXL_PFE_PF_HIT);
      o.pf_late   = (ev.pf.kind == axl_pkg::AXL_PFE_INFLIGHT_HIT);
      if (o.pf_useful) n_useful++;
      if (o.pf_late) n_late++;
    end
    m = m + 32'(k) + 1;
    last_part = ev.pf.part;
    if (m >= list.size() && !fmt_err) play_end = 1'b1;
    return o;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Checks of the design's requests
  // -------------------------------------------------------------------------------------------
  // A list write of line l with data d.
  function string check_write(line_t l, data_t d);
    wr_t w;
    if (wr_exp.size() == 0) return $sformatf("list write of line %h, none owed", l);
    w = wr_exp.pop_front();
    if (l != w.l) return $sformatf("list write of line %h, list line %0d (%h) owed", l, w.n, w.l);
    if (d != w.d) return $sformatf("list line %0d written as %h, expected %h", w.n, d, w.d);
    return "";
  endfunction

  // A list read of line l: the next line in order, below len, at most one line past the end
  // line (read-ahead sent before the end line was decoded).
  function string check_read(line_t l);
    int unsigned n;
    if (!play_mode()) return $sformatf("list read of line %h in a record-only pass", l);
    n = rd_next;
    if (l != buf_line(sel, n)) begin
      return $sformatf("list read of line %h, list line %0d (%h) next", l, n, buf_line(sel, n));
    end
    if (n >= buf_len(sel)) return $sformatf("list read of line %0d at or past len", n);
    if (n > rd_first + list_lines) return $sformatf("list read of line %0d, past the end", n);
    rd_next++;
    return "";
  endfunction

  // A prefetch of line l. m_lo is the match pointer as it stood when the request's entry was
  // chosen at the latest (an entry below it was skipped and may not be fetched); m_hi the
  // match pointer as it stood when the request left at the earliest (entries below it may
  // have been passed over by a match). Allowed: the first entry after the last one prefetched,
  // passing over only entries below m_hi or in the scratchpad window, below m + depth.
  function string check_prefetch(line_t l, int unsigned m_lo, int unsigned m_hi);
    int unsigned lim;
    int j;
    lim = m + depth();
    if (lim > list.size()) lim = list.size();
    j = -1;
    for (int unsigned i = 32'(last_iss + 1); i < lim; i++) begin
      if (list[i].line == l) begin
        j = int'(i);
        break;
      end
      if (i >= m_hi && !in_spm(list[i].line)) break;  // an entry that should have left first
    end
    if (j < 0) begin
      return $sformatf(
          "prefetch of line %h: not the next entry after %0d below %0d (m %0d, %0d entries)",
          l,
          last_iss,
          lim,
          m,
          list.size()
      );
    end
    if (in_spm(l)) return $sformatf("prefetch of line %h in the scratchpad window", l);
    if (32'(j) < m_lo) begin
      return $sformatf("prefetch of entry %0d, skipped by a match (m %0d)", j, m_lo);
    end
    last_iss = j;
    issued[32'(j)] = 1'b1;
    return "";
  endfunction

  // Entries the engine may still prefetch: from max(last + 1, m) to min(m + depth, end),
  // scratchpad entries excluded.
  function int unsigned pending();
    int unsigned lo;
    int unsigned lim;
    int unsigned c;
    lo = 32'(last_iss + 1);
    if (lo < m) lo = m;
    lim = m + depth();
    if (lim > list.size()) lim = list.size();
    c = 0;
    for (int unsigned i = lo; i < lim; i++) if (!in_spm(list[i].line)) c++;
    return c;
  endfunction

  // Partition of a prefetch.
  function bit [2:0] pf_part();
    return cfg.part_en ? cfg.part : last_part;
  endfunction

  // Position of the next unmatched entry (the saved state in PAUSED); valid below the end.
  function bit pos_known();
    return m < list.size();
  endfunction

  function int unsigned pos_line();
    return list[m].n;
  endfunction

  function int unsigned pos_slot();
    return list[m].slot;
  endfunction

  // A list error seen by the engine (first only).
  function void error(axl_lpf_pkg::axl_lpf_err_e e, line_t l);
    if (err == axl_lpf_pkg::LPF_ERR_NONE) begin
      err = e;
      err_line = l;
    end
    open.delete();
    state = axl_lpf_pkg::LPF_ST_ERROR;
  endfunction

  // List line n (from the buffer's line 0) is part of the list replayed in this run.
  function bit in_list(int unsigned n);
    return n >= rd_first && n < rd_first + list_lines;
  endfunction

  // Entries from list line n on never reach the ring (a list error there).
  function void truncate(int unsigned n);
    while (list.size() > 0 && list[$].n >= n) void'(list.pop_back());
  endfunction

endclass
