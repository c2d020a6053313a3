// Memory of the list prefetcher's reference model: the lines a list lives in, in DRAM or in
// the scratchpad window, and the answer each list read or write gets.
//
// Lines are kept by line address. A line never written reads as its background value, a
// function of the line address, so that a list read of an unwritten line is still checkable.
// Errors are injected per line: a read or write of a marked line is answered SLVERR or DECERR,
// or a read returns the line with poisoned words. Every list access is logged in order, with
// the place it went to (DRAM or window), for the traffic figures and the placement checks.
class axl_ref_lpf_mem;

  typedef bit [33:0] line_t;
  typedef bit [511:0] data_t;

  typedef enum int {
    LpfMemOkay,
    LpfMemSlverr,
    LpfMemDecerr,
    LpfMemPoison
  } err_e;

  typedef struct {
    bit    write;
    line_t line;
    bit    in_window;
    err_e  answer;
  } access_t;

  data_t lines[line_t];
  err_e err_rd[line_t];  // injected answer of a read of the line
  err_e err_wr[line_t];  // injected answer of a write of the line
  access_t log[$];
  bit [39:0] win_base;  // scratchpad window base, aligned to win_bytes
  bit [39:0] win_bytes;
  int unsigned n_rd_dram;
  int unsigned n_rd_win;
  int unsigned n_wr_dram;
  int unsigned n_wr_win;

  function new(bit [39:0] base, bit [39:0] bytes);
    win_base  = base;
    win_bytes = bytes;
  endfunction

  function bit in_window(line_t l);
    bit [39:0] a;
    a = {l, 6'd0};
    return (a >= win_base) && ((a - win_base) < win_bytes);
  endfunction

  // Background value of a line never written: distinct per line, never an end mark by chance
  // in a test that checks list content (the tests compare written lines only).
  function data_t background(line_t l);
    data_t d;
    for (int unsigned w = 0; w < 8; w++) d[w*64+:64] = {30'h2aaa_aaaa, l} ^ 64'(w);
    return d;
  endfunction

  function data_t peek(line_t l);
    return lines.exists(l) ? lines[l] : background(l);
  endfunction

  // A list write of a whole line; returns the answer. A failed write leaves the line unchanged.
  function err_e write(line_t l, data_t d);
    err_e a;
    a = err_wr.exists(l) ? err_wr[l] : LpfMemOkay;
    if (a == LpfMemPoison) a = LpfMemOkay;  // poison applies to reads only
    if (a == LpfMemOkay) lines[l] = d;
    log.push_back('{1'b1, l, in_window(l), a});
    if (in_window(l)) n_wr_win++;
    else n_wr_dram++;
    return a;
  endfunction

  // A list read of a whole line; returns the answer and the data.
  function err_e read(line_t l, output data_t d);
    err_e a;
    a = err_rd.exists(l) ? err_rd[l] : LpfMemOkay;
    d = peek(l);
    log.push_back('{1'b0, l, in_window(l), a});
    if (in_window(l)) n_rd_win++;
    else n_rd_dram++;
    return a;
  endfunction

  function void clear_errors();
    err_rd.delete();
    err_wr.delete();
  endfunction

  function void clear_counts();
    log.delete();
    n_rd_dram = 0;
    n_rd_win  = 0;
    n_wr_dram = 0;
    n_wr_win  = 0;
  endfunction

endclass
