// Transaction-level reference model of the memory seen through the cache, written from the
// specification ("Address map and request attributes", "Ordering and completion", "Error
// responses") and the AMBA AXI rules.
//
// Content: a sparse byte memory; a byte never written holds axl_dv_init_byte(addr), the initial
// content shared with the DRAM models. The model is the settled memory: the scoreboard keeps
// the writes whose order against reads is still open and folds them in here once no read can
// see an older value. Expected responses: SLVERR for an illegal burst, DECERR for a scratchpad
// slot beyond the scratchpad ways, the downstream response for a read of a line whose refill
// the DRAM models answer with an error (configured by the test, mirrored here), else OKAY.
// Atomics (axl_ref_amo): the response the cache gives an atomic and the value it leaves.
// Exclusives: one monitor model per port (axl_ref_excl). Scratchpad: the window's bytes are
// content like any other; a test reads back only what it wrote in the window since the ways
// were given to the scratchpad, and forgets the window when they are returned.
// Lost dirty data: a reset, or an invalidation, drops the cache's dirty lines, so a byte may
// then hold any value ever written to it (`ever`). The model never loads those bytes from the
// DRAM image: it checks that the image holds one of those values, keeps the set as the byte's
// settled content (`unk`), and the first read of the byte fixes which one it holds (pin).
//
// Poison (architecture, "Poison and error containment"): a 64-bit word is poisoned from the
// time the test makes it so (an injected uncorrectable error, or poison preloaded in the DRAM
// model); an R beat whose bytes overlap a poisoned word answers SLVERR, and an atomic whose
// operand word is poisoned answers SLVERR and writes nothing. One rule on every write path
// (architecture, "Poison and error containment"): a full-line write, one burst whose strobes
// cover all 64 bytes of the line, replaces the line and clears the poison of its words; any
// other write leaves every poisoned word poisoned, a write of all eight bytes of the word
// included, when it is performed in the cache. A write that goes around the cache (a
// non-allocating write miss) leaves the poison to memory, whose rule (the DRAM model's, AMBA 5
// Poison) clears a word written whole; the scoreboard does not tell the model whether a write
// went around, so a word written whole by a burst that is not a full-line write may be either
// afterwards (`maybe`). The poison moves with the data through eviction and refill, so it
// belongs to the address here. An invalidation or a reset leaves a poisoned word poisoned or
// not (the line may or may not have been written back with its poison), until a full-line
// write clears it.
class axl_ref_mem;

  typedef struct {
    longint t_set;   // cycle from which the word is poisoned
    longint clr_aw;  // AW and B of the first write that covered the whole word, -1: none
    longint clr_b;
    bit     maybe;   // an invalidation or a reset may have dropped the poison
  } poison_t;

  typedef struct {
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0]  resp;
  } err_range_t;

  axl_ref_map map;
  axl_ref_excl excl[];
  bit [7:0] mem[bit [39:0]];
  err_range_t rd_err[$];  // read error ranges of the DRAM models, line granular
  bit [255:0] ever[bit [39:0]];  // values ever written to a byte (all ones: any value)
  bit [255:0] unk[bit [39:0]];  // settled content known only as a set of values
  bit [7:0] poked[bit [39:0]];  // bytes the test wrote into the DRAM behind the cache
  poison_t poison[bit [36:0]];  // poisoned 64-bit words, by word address
  bit ever_poison[bit [36:0]];  // words that were poisoned at some time
  int unsigned n_image_errors;  // DRAM bytes or poison bits no legal history explains
  // Words written whole by the burst the scoreboard is folding in (word_overwritten), per line.
  longint cur_aw;
  longint cur_b;
  bit [7:0] cur_cover[bit [33:0]];

  function new(int unsigned num_ports, int unsigned num_banks, int unsigned num_ways,
               int unsigned cache_bytes);
    map = new(num_banks, num_ways, cache_bytes);
    n_image_errors = 0;
    cur_aw = -1;
    cur_b = -1;
    excl = new[num_ports];
    foreach (excl[p]) excl[p] = new(8);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Content
  // ------------------------------------------------------------------------------------------
  function bit [7:0] get_byte(bit [39:0] a);
    if (mem.exists(a)) return mem[a];
    return axl_dv_init_byte(a);
  endfunction

  function void set_byte(bit [39:0] a, bit [7:0] v);
    mem[a] = v;
    if (unk.exists(a)) unk.delete(a);
  endfunction

  // Forgets every write: the content becomes the initial content again.
  function void clear();
    mem.delete();
    unk.delete();
    ever.delete();
    poked.delete();
    poison.delete();
    foreach (excl[p]) excl[p].clear();
  endfunction

  // A value written to byte `a` through the cache (or behind it, by a test).
  function void note_written(bit [39:0] a, bit [7:0] v);
    if (!ever.exists(a)) ever[a] = '0;
    ever[a][v] = 1'b1;
  endfunction

  // A write whose data is not known (in flight at a reset) may have reached byte `a`.
  function void forget_byte(bit [39:0] a);
    ever[a] = '1;
  endfunction

  // Whether `v` is a legal settled value of byte `a`.
  function bit settled_ok(bit [39:0] a, bit [7:0] v);
    if (unk.exists(a)) return unk[a][v];
    return get_byte(a) == v;
  endfunction

  function bit settled_unknown(bit [39:0] a);
    return unk.exists(a);
  endfunction

  function void settled_values(bit [39:0] a, ref bit [7:0] q[$]);
    q.delete();
    if (!unk.exists(a)) begin
      q.push_back(get_byte(a));
      return;
    end
    for (int v = 0; v < 256; v++) if (unk[a][v]) q.push_back(8'(v));
  endfunction

  // A read returned `v` from the settled content: a byte known only as a set now holds `v`.
  function void pin(bit [39:0] a, bit [7:0] v);
    if (unk.exists(a)) set_byte(a, v);
  endfunction

  // The test changed byte `a` of the DRAM behind the cache to `v`.
  function void note_poke(bit [39:0] a, bit [7:0] v);
    poked[a] = v;
  endfunction

  // Values byte `a` may hold once its dirty copy was dropped: what the DRAM may hold, i.e.
  // every value ever written to it through the cache (a write-back may have taken any of them
  // there), and the DRAM's own content before those: the last value the test put there behind
  // the cache, else the initial content.
  function bit [255:0] lost_values(bit [39:0] a);
    bit [255:0] l;
    l = ever.exists(a) ? ever[a] : '0;
    if (poked.exists(a)) l[poked[a]] = 1'b1;
    else l[axl_dv_init_byte(a)] = 1'b1;
    return l;
  endfunction

  // Checks a byte of the DRAM image against the values the byte may hold, then keeps those
  // values as the settled content.
  function void lose_byte(bit [39:0] a, bit [7:0] image);
    bit [255:0] l;
    int n;
    l = lost_values(a);
    if (!l[image]) begin
      n_image_errors++;
      if (n_image_errors <= 20) begin
        $display("[%0t] MODEL: DRAM image byte %h = %h, never written there (settled %h)", $time,
                 a, image, get_byte(a));
      end
    end
    n = $countones(l);
    if (n == 1) begin
      for (int v = 0; v < 256; v++) if (l[v]) set_byte(a, 8'(v));
    end else begin
      unk[a] = l;
    end
  endfunction

  // A poison bit of the DRAM image for a word the model never held poisoned is an error.
  function void check_image_poison(bit [36:0] w);
    if (ever_poison.exists(w)) return;
    n_image_errors++;
    if (n_image_errors <= 20) begin
      $display("[%0t] MODEL: DRAM image word %h poisoned, never poisoned here", $time, {w, 3'd0});
    end
  endfunction

  // After a reset: every byte ever written (and every byte the DRAM image holds) may hold any
  // of its values; poisoned words may have lost their poison.
  function void after_reset();
    bit [ 7:0] img[bit [39:0]];
    bit [36:0] pw [$];
    axl_dram_model::snapshot(img);
    foreach (img[a]) lose_byte(a, img[a]);
    foreach (ever[a]) if (!img.exists(a)) lose_byte(a, axl_dv_init_byte(a));
    axl_dram_model::poisoned_words(pw);
    foreach (pw[i]) check_image_poison(pw[i]);
    foreach (poison[w]) poison[w].maybe = 1'b1;
    foreach (excl[p]) excl[p].clear();
  endfunction

  function int unsigned take_image_errors();
    int unsigned n;
    n = n_image_errors;
    n_image_errors = 0;
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Downstream error ranges (the test programs the DRAM models and this model alike)
  // ------------------------------------------------------------------------------------------
  function void add_read_err_range(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp);
    err_range_t r;
    r.lo   = lo & ~40'h3f;
    r.hi   = hi | 40'h3f;
    r.resp = resp;
    rd_err.push_back(r);
  endfunction

  function void clear_err_ranges();
    rd_err.delete();
  endfunction

  // Response of a refill of the line holding `a`: the same response goes to every requester
  // waiting on that line.
  function bit [1:0] refill_resp(bit [39:0] a);
    foreach (rd_err[i]) begin
      if (a >= rd_err[i].lo && a <= rd_err[i].hi) return rd_err[i].resp;
    end
    return 2'b00;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Expected responses
  // ------------------------------------------------------------------------------------------
  // Response of beat `i` of a read burst.
  function bit [1:0] read_resp(bit [39:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                               int unsigned bus_bytes, int unsigned i);
    bit [39:0] a;
    if (!axl_ref_axi::burst_legal(addr, len, size, burst, bus_bytes)) return 2'b10;
    a = axl_ref_axi::beat_addr(addr, len, size, burst, i);
    if (map.spm_decerr(a)) return 2'b11;
    if (map.in_spm_window(a)) return 2'b00;
    return refill_resp(a);
  endfunction

  // Response of a write burst (one B). Write data of an illegal burst is dropped; a burst that
  // touches a scratchpad slot beyond the scratchpad ways gets DECERR.
  function bit [1:0] write_resp(bit [39:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                int unsigned bus_bytes);
    if (!axl_ref_axi::burst_legal(addr, len, size, burst, bus_bytes)) return 2'b10;
    for (int unsigned i = 0; i <= len; i++) begin
      if (map.spm_decerr(axl_ref_axi::beat_addr(addr, len, size, burst, i))) return 2'b11;
    end
    return 2'b00;
  endfunction

  // Whether the data of a read beat is defined: only beats answered OKAY carry data.
  function bit read_data_defined(bit [1:0] resp);
    return resp == 2'b00 || resp == 2'b01;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Atomics
  // ------------------------------------------------------------------------------------------
  // Response of an atomic (B, and every R beat of Load, Swap and Compare): SLVERR when the cache
  // does not accept it, the refill's response when its line's refill fails, else OKAY.
  function bit [1:0] atomic_resp(bit [5:0] atop, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                 bit [1:0] burst, bit lock, int unsigned bus_bytes);
    string unused_why;
    if (!axl_ref_amo::accepted(
            atop, addr, len, size, burst, lock, bus_bytes, map.in_spm_window(addr), unused_why
        )) begin
      return 2'b10;
    end
    return refill_resp(addr);
  endfunction

  // Value of `n` bytes at `a` in the settled content, little-endian.
  function bit [63:0] get_value(bit [39:0] a, int unsigned n);
    bit [63:0] v;
    v = '0;
    for (int unsigned i = 0; i < n; i++) v[8*i+:8] = get_byte(a + 40'(i));
    return v;
  endfunction

  function void set_value(bit [39:0] a, int unsigned n, bit [63:0] v);
    for (int unsigned i = 0; i < n; i++) set_byte(a + 40'(i), v[8*i+:8]);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Exclusives
  // ------------------------------------------------------------------------------------------
  // Response of every beat of an exclusive read whose plain response would be `plain`: EXOKAY
  // for a supported exclusive read (legal, within one line), OKAY for any other (a normal read),
  // errors unchanged.
  function bit [1:0] excl_read_resp(bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                    bit [1:0] plain);
    if (plain != 2'b00) return plain;
    return axl_ref_excl::supported(addr, len, size) ? 2'b01 : 2'b00;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Maintenance and scratchpad
  // ------------------------------------------------------------------------------------------
  // Lines [lo, hi] were invalidated (their dirty data may be lost): each byte may hold any
  // value written to it, checked against the DRAM image and fixed by its first read; a
  // poisoned word may have lost its poison.
  function void reload_lines(bit [33:0] lo, bit [33:0] hi);
    bit [39:0] a;
    for (bit [33:0] l = lo; l <= hi; l++) begin
      for (int unsigned b = 0; b < 64; b++) begin
        a = {l, 6'(b)};
        lose_byte(a, axl_dram_model::read_byte(a));
      end
      for (int unsigned k = 0; k < 8; k++) begin
        if (poison.exists({l, 3'(k)})) poison[{l, 3'(k)}].maybe = 1'b1;
        if (axl_dram_model::is_poisoned({l, 6'(8 * k)})) check_image_poison({l, 3'(k)});
      end
      if (l == '1) break;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Poison
  // ------------------------------------------------------------------------------------------
  // Poison is word granular: the low three address bits are not used below.
  /* verilator lint_off UNUSEDSIGNAL */
  // The 64-bit word holding `a` is poisoned from cycle `t`.
  function void poison_word(bit [39:0] a, longint t);
    poison_t p;
    p.t_set = t;
    p.clr_aw = -1;
    p.clr_b = -1;
    p.maybe = 1'b0;
    poison[a[39:3]] = p;
    ever_poison[a[39:3]] = 1'b1;
  endfunction

  // A write burst between t_aw and t_b covered every byte of the word holding `a`. The
  // scoreboard names the words of one burst one after the other, so the words of the current
  // burst are gathered per line: once all eight words of a line are named by one burst, it was
  // a full-line write and the line's poison clears; a word written whole by a burst that does
  // not cover its line stays poisoned in the cache and clears when the write went around it
  // (see the header), so it becomes `maybe`.
  function void word_overwritten(bit [39:0] a, longint t_aw, longint t_b);
    bit [33:0] l;
    if (t_aw != cur_aw || t_b != cur_b) begin
      cur_aw = t_aw;
      cur_b  = t_b;
      cur_cover.delete();
    end
    l = a[39:6];
    if (!cur_cover.exists(l)) cur_cover[l] = '0;
    cur_cover[l][a[5:3]] = 1'b1;
    if (poison.exists(a[39:3]) && t_aw >= poison[a[39:3]].t_set) poison[a[39:3]].maybe = 1'b1;
    if (cur_cover[l] != 8'hff) return;
    for (int unsigned k = 0; k < 8; k++) line_replaced({l, 3'(k)}, t_aw, t_b);
  endfunction

  // A full-line write between t_aw and t_b replaced word `w`: its poison clears.
  function void line_replaced(bit [36:0] w, longint t_aw, longint t_b);
    if (!poison.exists(w)) return;
    if (poison[w].clr_b >= 0 || t_aw < poison[w].t_set) return;
    poison[w].clr_aw = t_aw;
    poison[w].clr_b  = t_b;
  endfunction

  // Poison of the word holding `a` for an access between t_ar and t_rd: 0 not poisoned,
  // 1 poisoned, 2 either (the access overlaps the poisoning or the clearing write, or the
  // poison may have been dropped).
  function int poison_state(bit [39:0] a, longint t_ar, longint t_rd);
    poison_t p;
    if (!poison.exists(a[39:3])) return 0;
    p = poison[a[39:3]];
    if (p.clr_b >= 0) begin
      if (t_ar > p.clr_b) return 0;
      if (t_rd >= p.clr_aw) return 2;
    end
    if (t_rd < p.t_set) return 0;
    if (p.maybe || t_ar <= p.t_set) return 2;
    return 1;
  endfunction

  // Poison of the bytes [lo, hi] (one beat or one atomic operand): the strongest state of
  // the words they overlap (1 over 2 over 0).
  function int poison_range(bit [39:0] lo, bit [39:0] hi, longint t_ar, longint t_rd);
    int r;
    int st;
    r = 0;
    for (bit [36:0] w = lo[39:3]; w <= hi[39:3]; w++) begin
      st = poison_state({w, 3'd0}, t_ar, t_rd);
      if (st == 1) r = 1;
      else if (st == 2 && r == 0) r = 2;
    end
    return r;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Drops the words whose clearing write completed before every access still to be checked.
  function void prune_poison(longint t_min);
    bit [36:0] gone[$];
    foreach (poison[w]) if (poison[w].clr_b >= 0 && poison[w].clr_b < t_min) gone.push_back(w);
    foreach (gone[i]) poison.delete(gone[i]);
  endfunction

  // Forgets the written content of the scratchpad window (ways returned to the cache).
  function void forget_window();
    bit [39:0] gone[$];
    foreach (mem[a]) if (map.in_spm_window(a)) gone.push_back(a);
    foreach (gone[i]) mem.delete(gone[i]);
    gone.delete();
    foreach (unk[a]) if (map.in_spm_window(a)) gone.push_back(a);
    foreach (gone[i]) unk.delete(gone[i]);
    foreach (poison[w]) if (map.in_spm_window({w, 3'd0})) poison[w].maybe = 1'b1;
  endfunction

endclass
