// Pointer-chase workload of the list prefetcher bench: a random permutation of `n` distinct
// lines inside a window, visited in permutation order, each visit depending on the previous
// one (the next demand access leaves only after the previous one is answered).
//
// The sequence is drawn once from $urandom (seeded by +seed=N); `absent_one_in` > 0 marks one
// visit in that many absent from a later pass (the recorded miss does not recur), never the
// first or last visit, never two in a row, so that synchronisation is kept through the match
// window.
class tb_axl_lpf_chase;

  typedef bit [33:0] line_t;

  line_t seq[$];  // lines in visit order
  bit absent[$];  // visit i does not recur on the later passes

  // n lines from the window [lo, lo + span): distinct, in random order.
  function void draw(line_t lo, int unsigned span, int unsigned n);
    int unsigned pick[$];
    int unsigned j;
    int unsigned t;
    seq.delete();
    absent.delete();
    for (int unsigned i = 0; i < span; i++) pick.push_back(i);
    // Fisher-Yates on the first n positions.
    for (int unsigned i = 0; i < n; i++) begin
      j = i + ($urandom % (span - i));
      t = pick[i];
      pick[i] = pick[j];
      pick[j] = t;
      seq.push_back(lo + line_t'(pick[i]));
      absent.push_back(1'b0);
    end
  endfunction

  // One visit in `k` absent on the later passes, at a random place in each group of k.
  function void mark_absent(int unsigned k);
    int unsigned p;
    for (int unsigned g = 0; g + k <= seq.size(); g += k) begin
      p = g + 1 + ($urandom % (k - 2));
      if (p + 1 < seq.size()) absent[p] = 1'b1;
    end
  endfunction

  function int unsigned n_absent();
    int unsigned c;
    c = 0;
    foreach (absent[i]) if (absent[i]) c++;
    return c;
  endfunction

endclass
