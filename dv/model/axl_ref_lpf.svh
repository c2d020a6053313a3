// Reference model of one list prefetch engine: record and replay of a miss sequence.
//
// Record: every demand read miss of the bound source inside the window is appended to the list
// as a line address; the entries are packed into list lines (pack_line), the list ends with an
// end mark, and recording stops at the programmed length with the overflow flag.
// Replay: each demand miss (and each hit on a line the engine prefetched) is compared with the
// next unmatched entry and the MatchWin - 1 after it; on a match at entry m the next unmatched
// entry becomes m + 1 and the entries up to m + depth may be prefetched, in list order, each at
// most once, never at or past the end of the list. A miss that matches nothing leaves the
// position unchanged (a miss of match). Entries skipped by a match are never prefetched later.
// Pause holds the position and issues nothing; save and restore copy the position and state.
// Re-record while replaying collects a new list that replaces the old one at the end of the
// pass.
//
// The model states what may happen and checks what did; it never takes a value from the design.
class axl_ref_lpf;

  typedef bit [33:0] line_t;
  typedef bit [511:0] data_t;

  localparam int unsigned MatchWin = 8;  // next unmatched entry and the seven after it

  typedef enum int {
    LpfIdle,
    LpfRecord,
    LpfReplay,
    LpfDone,
    LpfError
  } state_e;

  // Position and state of an engine, as saved and restored.
  typedef struct {
    state_e      state;
    bit          paused;
    int unsigned next;       // next unmatched entry
    int unsigned issue_lim;  // entries below this index may be prefetched
    int          last_iss;   // last entry prefetched, -1 for none
    int unsigned rec_count;  // entries recorded
    bit          overflow;
  } pos_t;

  // List format (filled in from the unit specification): entry width and entries per line.
  int unsigned entry_w;
  int unsigned entries_per_line;

  // Configuration
  line_t list_base;  // first line of the list read on replay
  line_t rec_base;  // first line of the list written on record
  int unsigned len;  // list length, entries (record limit; replay end)
  int unsigned depth;  // prefetch depth, entries after a match
  line_t win_lo;  // recording window, line addresses, inclusive
  line_t win_hi;

  // State
  pos_t pos;
  line_t rec[$];  // entries recorded in this pass
  line_t list[$];  // entries of the list replayed
  int unsigned n_match;
  int unsigned n_nomatch;
  int unsigned n_issued;
  int issued_idx[$];  // entry index of every prefetch, in order
  bit ahead[line_t];  // lines prefetched and not yet used by a demand access

  function new(int unsigned ew, int unsigned epl);
    entry_w = ew;
    entries_per_line = epl;
    reset();
  endfunction

  function void reset();
    pos = '{LpfIdle, 1'b0, 0, 0, -1, 0, 1'b0};
    rec.delete();
    list.delete();
    issued_idx.delete();
    ahead.delete();
    n_match   = 0;
    n_nomatch = 0;
    n_issued  = 0;
  endfunction

  // -------------------------------------------------------------------------------------------
  // List format
  // -------------------------------------------------------------------------------------------
  // Entry value of a line address and of the end mark (all ones, never a line of the window).
  function bit [63:0] end_mark();
    return (64'(1) << entry_w) - 1;
  endfunction

  function bit [63:0] enc(line_t l);
    return 64'(l) & end_mark();
  endfunction

  // List line k of entries e[] (end mark after the last, when it falls in this line; unused
  // entries after the mark are zero).
  function data_t pack_line(line_t e[$], int unsigned k, bit with_end);
    data_t d;
    int unsigned i;
    d = '0;
    for (int unsigned j = 0; j < entries_per_line; j++) begin
      i = k * entries_per_line + j;
      if (i < e.size()) d[j*entry_w+:64] = enc(e[i]);
      else if (with_end && i == e.size()) d[j*entry_w+:64] = end_mark();
    end
    return d;
  endfunction

  // Lines of the list e[] as written: ceil((n + 1) / epl) with the end mark, n / epl rounded up
  // when the list is full (no room for the mark: the length ends it).
  function int unsigned lines_of(int unsigned n, bit with_end);
    int unsigned k;
    k = with_end ? n + 1 : n;
    return (k + entries_per_line - 1) / entries_per_line;
  endfunction

  // Decodes a list from memory: entries up to the end mark or `max_n` entries.
  function void load(axl_ref_lpf_mem mem, line_t base, int unsigned max_n);
    data_t d;
    bit [63:0] v;
    list.delete();
    for (int unsigned i = 0; i < max_n; i++) begin
      if (i % entries_per_line == 0) d = mem.peek(base + line_t'(32'(i / entries_per_line)));
      v = d[(i%entries_per_line)*entry_w+:64] & end_mark();
      if (v == end_mark()) break;
      list.push_back(line_t'(v));
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Record
  // -------------------------------------------------------------------------------------------
  function bit in_win(line_t l);
    return (l >= win_lo) && (l <= win_hi);
  endfunction

  function void start_record();
    rec.delete();
    pos.rec_count = 0;
    pos.overflow  = 1'b0;
    if (pos.state != LpfReplay) pos.state = LpfRecord;
  endfunction

  // A demand read miss of the bound source; returns 1 when it is recorded.
  function bit record_miss(line_t l);
    if (pos.paused || !(pos.state inside {LpfRecord, LpfReplay})) return 1'b0;
    if (!in_win(l)) return 1'b0;
    if (pos.rec_count >= len) begin
      pos.overflow = 1'b1;
      return 1'b0;
    end
    rec.push_back(l);
    pos.rec_count++;
    return 1'b1;
  endfunction

  // Image of the recorded list: line k of the list at rec_base.
  function int unsigned rec_lines();
    return lines_of(rec.size(), rec.size() < len);
  endfunction

  function data_t rec_line(int unsigned k);
    return pack_line(rec, k, rec.size() < len);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Replay
  // -------------------------------------------------------------------------------------------
  function void start_replay(axl_ref_lpf_mem mem);
    load(mem, list_base, len);
    pos.state = LpfReplay;
    pos.next = 0;
    pos.issue_lim = 0;
    pos.last_iss = -1;
    issued_idx.delete();
    ahead.delete();
  endfunction

  // Index of the entry a demand access matches, or -1.
  function int match_of(line_t l);
    for (int unsigned k = 0; k < MatchWin; k++) begin
      if (pos.next + k >= list.size()) break;
      if (list[pos.next+k] == l) return int'(pos.next + k);
    end
    return -1;
  endfunction

  // A demand miss, or a hit on a line the engine prefetched; returns the matched entry or -1.
  function int replay_access(line_t l);
    int m;
    int unsigned lim;
    if (pos.state != LpfReplay || pos.paused) return -1;
    if (ahead.exists(l)) ahead.delete(l);
    m = match_of(l);
    if (m < 0) begin
      n_nomatch++;
      return -1;
    end
    n_match++;
    pos.next = 32'(m) + 1;
    lim = pos.next + depth;
    if (lim > list.size()) lim = list.size();
    if (lim > pos.issue_lim) pos.issue_lim = lim;
    if (pos.next >= list.size()) pos.state = LpfDone;
    return m;
  endfunction

  // A prefetch the design issued; returns "" when the rule allows it, else the reason. Allowed:
  // an entry after the last one prefetched, below the limit, not before the next unmatched
  // entry of the last match (a skipped entry is never fetched), in list order.
  function string prefetch(line_t l);
    int i;
    i = -1;
    for (int unsigned k = 32'(pos.last_iss + 1); k < pos.issue_lim; k++) begin
      if (list[k] == l && k + 1 >= pos.next) begin
        i = int'(k);
        break;
      end
    end
    if (pos.paused) return $sformatf("prefetch of line %h while paused", l);
    if (i < 0) begin
      return $sformatf(
          "prefetch of line %h: not an entry in (%0d, %0d) of the list of %0d entries",
          l,
          pos.last_iss,
          pos.issue_lim,
          list.size()
      );
    end
    pos.last_iss = i;
    issued_idx.push_back(i);
    ahead[l] = 1'b1;
    n_issued++;
    return "";
  endfunction

  // Entries that may still be prefetched now (for the "issued what it may" checks).
  function int unsigned pending();
    int unsigned lo;
    lo = 32'(pos.last_iss + 1);
    if (lo < pos.next) lo = pos.next;
    return (pos.issue_lim > lo) ? pos.issue_lim - lo : 0;
  endfunction

  // End of pass: a list recorded during the replay replaces the old one.
  function void end_pass();
    if (rec.size() != 0) list_base = rec_base;
    pos.state = LpfDone;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Pause, resume, save, restore, errors
  // -------------------------------------------------------------------------------------------
  function void pause();
    pos.paused = 1'b1;
  endfunction

  function void resume();
    pos.paused = 1'b0;
  endfunction

  function pos_t save();
    return pos;
  endfunction

  function void restore(pos_t p);
    pos = p;
  endfunction

  function void error_stop();
    pos.state = LpfError;
  endfunction

endclass
