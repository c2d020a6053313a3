// Request generator of the bank unit testbench.
//
// Builds axl_req_t records over an address set chosen to make the bank's hard cases frequent:
// a few hot lines of one set (same-line ordering, secondary misses, writes merging into MSHRs,
// set hazards), more lines per hot set than the bank has ways (conflict misses and dirty
// evictions), and a pool of lines spread over every set (capacity traffic, independent sets).
// Line addresses of the pools have bit 33 clear; bit 33 set is left to the final flush, whose
// lines are therefore never written. Plain $urandom throughout: no constraint solver.
`ifndef TB_AXL_BANK_REQ_GEN_SVH
`define TB_AXL_BANK_REQ_GEN_SVH

class tb_axl_bank_req_gen;

  localparam int unsigned LineAddrW = axl_pkg::LineAddrW;
  localparam int unsigned LineBytes = axl_pkg::LineBytes;
  localparam int unsigned NumHotSets = 4;
  localparam int unsigned NumHotLines = 3;
  localparam int unsigned NumWideLines = 192;

  typedef logic [LineAddrW-1:0] line_addr_t;

  // Kinds of request the generator makes.
  typedef enum int unsigned {
    GEN_READ,
    GEN_WRITE_PART,  // allocating write, random byte strobes
    GEN_WRITE_FULL,  // allocating full-line write (no refill needed)
    GEN_WRITE_NOALLOC,  // non-allocating write, partial or full
    GEN_PREFETCH,
    GEN_ATOMIC,  // AMBA 5 atomic on 1 to 8 bytes
    GEN_SPM,  // scratchpad read or write at (set, way), sometimes of a way that is not scratchpad
    GEN_MAINT,  // clean or clean-and-invalidate, by address or by set and way
    GEN_NUM_KINDS
  } gen_kind_e;

  // Shape of the configuration.
  int unsigned ways;
  int unsigned sets;
  int unsigned set_w;
  int unsigned sel_w;
  int unsigned num_parts;
  logic [axl_pkg::MaxWays-1:0] spm_ways;  // scratchpad ways (fixed for the run)

  // Address pools.
  int unsigned hot_set[NumHotSets];
  line_addr_t conflict[NumHotSets][$];
  line_addr_t wide[$];

  // Weights of the request kinds and of the pools (percent: hot lines, conflict lines; the rest
  // goes to the wide pool).
  int unsigned kind_w[GEN_NUM_KINDS];
  int unsigned hot_pct;
  int unsigned conflict_pct;

  function new(int unsigned ways_i, int unsigned sets_i, int unsigned set_w_i, int unsigned sel_w_i,
               int unsigned num_parts_i);
    ways = ways_i;
    sets = sets_i;
    set_w = set_w_i;
    sel_w = sel_w_i;
    num_parts = num_parts_i;
    // Hot sets: the first and last set and two random ones, all distinct.
    hot_set[0] = 0;
    hot_set[1] = sets - 1;
    for (int unsigned i = 2; i < NumHotSets; i++) begin
      bit dup;
      do begin
        hot_set[i] = $urandom_range(sets - 2, 1);
        dup = 1'b0;
        for (int unsigned j = 0; j < i; j++) if (hot_set[j] == hot_set[i]) dup = 1'b1;
      end while (dup);
    end
    // More distinct lines per hot set than ways: the set cannot hold them all.
    for (int unsigned i = 0; i < NumHotSets; i++) begin
      for (int unsigned k = 0; k < ways + ways / 2 + 2; k++) begin
        line_addr_t l;
        bit dup;
        do begin
          l   = make_line(hot_set[i], 1'b0);
          dup = 1'b0;
          for (int unsigned j = 0; j < unsigned'(conflict[i].size()); j++) begin
            if (conflict[i][j] == l) dup = 1'b1;
          end
        end while (dup);
        conflict[i].push_back(l);
      end
    end
    for (int unsigned k = 0; k < NumWideLines; k++) begin
      wide.push_back(make_line($urandom_range(sets - 1, 0), 1'b0));
    end
    set_mix(45, 20, 10, 17, 8);
    set_mix_ext(6, 4, 3);
    spm_ways = '0;
    hot_pct = 30;
    conflict_pct = 45;
  endfunction

  // A line address of set `set`: random tag bits (bit 33 is `flush`), random bank-select bits.
  function line_addr_t make_line(int unsigned set, bit flush);
    line_addr_t l;
    l = line_addr_t'({$urandom(), $urandom()});
    l[LineAddrW-1] = flush;
    for (int unsigned b = 0; b < set_w; b++) l[sel_w+b] = 1'((set >> b) & 1);
    return l;
  endfunction

  // Flush line number `round` of set `set`: bit 33 set, the round in the low tag bits.
  function line_addr_t flush_line(int unsigned set, int unsigned round);
    line_addr_t l;
    l = '0;
    l[LineAddrW-1] = 1'b1;
    for (int unsigned b = 0; b < set_w; b++) l[sel_w+b] = 1'((set >> b) & 1);
    l = l | (line_addr_t'(64'(round) + 1) << (sel_w + set_w));
    return l;
  endfunction

  function int unsigned set_of(line_addr_t l);
    return 32'(l >> sel_w) & ((32'd1 << set_w) - 1);
  endfunction

  // Weights of the kinds; atomics, scratchpad and maintenance requests keep theirs.
  function void set_mix(int unsigned rd, int unsigned wr_part, int unsigned wr_full,
                        int unsigned wr_noalloc, int unsigned pf);
    kind_w[GEN_READ] = rd;
    kind_w[GEN_WRITE_PART] = wr_part;
    kind_w[GEN_WRITE_FULL] = wr_full;
    kind_w[GEN_WRITE_NOALLOC] = wr_noalloc;
    kind_w[GEN_PREFETCH] = pf;
  endfunction

  function line_addr_t pick_line();
    int unsigned p;
    logic [1:0] s;  // index into the NumHotSets hot sets
    p = $urandom_range(99);
    if (p < hot_pct) return conflict[0][$urandom_range(NumHotLines-1)];
    if (p < hot_pct + conflict_pct) begin
      s = 2'($urandom_range(NumHotSets - 1));
      return conflict[s][$urandom_range(unsigned'(conflict[s].size())-1)];
    end
    return wide[$urandom_range(unsigned'(wide.size())-1)];
  endfunction

  function gen_kind_e pick_kind();
    int unsigned total;
    int unsigned r;
    total = 0;
    for (int unsigned k = 0; k < GEN_NUM_KINDS; k++) total += kind_w[k];
    r = $urandom_range(total - 1);
    for (int unsigned k = 0; k < GEN_NUM_KINDS; k++) begin
      if (r < kind_w[k]) return gen_kind_e'(k);
      r -= kind_w[k];
    end
    return GEN_READ;
  endfunction

  // Byte strobes of a partial write: random bytes, one 8-byte word, a contiguous run, or a
  // single byte. Never empty.
  function logic [LineBytes-1:0] partial_strb();
    logic [LineBytes-1:0] s;
    int unsigned lo;
    int unsigned len;
    s = '0;
    case ($urandom_range(
        3
    ))
      0: begin
        for (int unsigned b = 0; b < LineBytes; b++) s[b] = ($urandom_range(99) < 40);
      end
      1: begin
        lo = 8 * $urandom_range(7);
        for (int unsigned b = 0; b < 8; b++) s[lo+b] = 1'b1;
      end
      2: begin
        lo  = $urandom_range(LineBytes - 1);
        len = $urandom_range(LineBytes - lo, 1);
        for (int unsigned b = 0; b < len; b++) s[lo+b] = 1'b1;
      end
      default: s[$urandom_range(LineBytes-1)] = 1'b1;
    endcase
    if (s == '0) s[$urandom_range(LineBytes-1)] = 1'b1;
    // Never the whole line (a run from byte 0 may cover it): a full-line write allocates without
    // a refill, and the directed checks of merging and failed refills wait for that refill.
    if (s == '1) s[LineBytes-1] = 1'b0;
    return s;
  endfunction

  function void set_mix_ext(int unsigned amo, int unsigned spm, int unsigned maint);
    kind_w[GEN_ATOMIC] = amo;
    kind_w[GEN_SPM] = spm;
    kind_w[GEN_MAINT] = maint;
  endfunction

  // An atomic of random operation and size at an aligned offset of `line`; the operand fills
  // wdata (only the lanes of the address are defined), the compare value fills amo_cmp.
  function void make_atomic(ref axl_pkg::axl_req_t r, input line_addr_t line);
    logic [1:0] sz;
    int unsigned off;
    sz = 2'($urandom_range(3));
    off = $urandom_range(LineBytes - 1) & ~((32'd1 << sz) - 1);
    r.op = axl_pkg::AXL_OP_ATOMIC;
    r.addr = {line, 6'(off)};
    r.amo_op = axl_pkg::axl_amo_op_e'($urandom_range(9));
    r.amo_size = sz;
    r.amo_ret = 1'($urandom_range(1));
    r.amo_cmp = {$urandom(), $urandom()};
    r.wstrb = '0;
    for (int unsigned b = 0; b < (32'd1 << sz); b++) r.wstrb[off+b] = 1'b1;
  endfunction

  // A scratchpad access: a scratchpad way most of the time, else any way index.
  function void make_spm(ref axl_pkg::axl_req_t r);
    int unsigned set;
    logic [axl_pkg::WayW-1:0] way;
    set = $urandom_range(sets - 1);
    way = axl_pkg::WayW'($urandom_range(axl_pkg::MaxWays - 1));
    if (spm_ways != '0 && $urandom_range(4) != 0) begin
      do way = axl_pkg::WayW'($urandom_range(ways - 1)); while (!spm_ways[way]);
    end
    r.addr = '0;
    r.addr[axl_pkg::OffW-1:0] = 6'($urandom_range(LineBytes - 1));
    for (int unsigned b = 0; b < set_w; b++) r.addr[axl_pkg::OffW+sel_w+b] = 1'((set >> b) & 1);
    r.way = way;
    if ($urandom_range(1) == 0) begin
      r.op = axl_pkg::AXL_OP_SPM_READ;
    end else begin
      r.op = axl_pkg::AXL_OP_SPM_WRITE;
      r.wstrb = ($urandom_range(2) == 0) ? '1 : partial_strb();
    end
  endfunction

  // A clean or clean-and-invalidate of `line`, or by set and way of its set, sometimes only
  // for one partition. Neither changes the content of memory as seen by a read.
  function void make_maint(ref axl_pkg::axl_req_t r, input line_addr_t line);
    r.op   = ($urandom_range(1) == 0) ? axl_pkg::AXL_OP_CLEAN : axl_pkg::AXL_OP_CLEAN_INVAL;
    r.addr = {line, 6'd0};
    if ($urandom_range(1) == 0) begin
      r.setway = 1'b1;
      r.way = axl_pkg::WayW'($urandom_range(ways - 1));
    end
    r.part_match = ($urandom_range(3) == 0);
  endfunction

  // need_words of a read at 64-bit word `word` of the line, as a front end sets it for the part
  // of a burst in one line: the whole line (all ones, or zero as the prefetcher and the
  // maintenance engine send it) for two reads in five, else a run of one to eight
  // words from `word`, upward and wrapping at the line end (an INCR burst ends at the line end,
  // a WRAP burst wraps within its aligned block; both are such runs).
  function logic [axl_pkg::WordsPerLine-1:0] need_of(logic [2:0] word);
    logic [axl_pkg::WordsPerLine-1:0] m;
    int unsigned n;
    if ($urandom_range(4) < 2) return $urandom_range(1) ? '1 : '0;  // zero counts as all ones
    m = '0;
    n = $urandom_range(axl_pkg::WordsPerLine, 1);
    for (int unsigned i = 0; i < n; i++) m[(32'(word)+i)%axl_pkg::WordsPerLine] = 1'b1;
    return m;
  endfunction

  // A request of kind `kind` to line `line`; `src` and `tag` are given by the caller.
  function axl_pkg::axl_req_t make_req(gen_kind_e kind, line_addr_t line, axl_pkg::axl_src_e src,
                                       logic [axl_pkg::ReqTagW-1:0] tag);
    axl_pkg::axl_req_t r;
    r = '0;
    r.addr = {line, 6'($urandom_range(LineBytes - 1))};
    r.src = src;
    r.tag = tag;
    r.part = 3'($urandom_range(num_parts - 1));
    r.pf_hint = ($urandom_range(3) == 0) ? axl_pkg::AXL_PF_NONE : axl_pkg::AXL_PF_NORMAL;
    r.qos = 4'($urandom());
    r.alloc = 1'b1;
    for (int unsigned w = 0; w < axl_pkg::LineBits / 32; w++) r.wdata[32*w+:32] = $urandom();
    r.need_words = '1;
    if (kind == GEN_READ) begin
      r.op = axl_pkg::AXL_OP_READ;
      r.need_words = need_of(r.addr[5:3]);
    end else if (kind == GEN_WRITE_PART) begin
      r.op = axl_pkg::AXL_OP_WRITE;
      r.wstrb = partial_strb();
    end else if (kind == GEN_WRITE_FULL) begin
      r.op = axl_pkg::AXL_OP_WRITE;
      r.wstrb = '1;
    end else if (kind == GEN_WRITE_NOALLOC) begin
      r.op = axl_pkg::AXL_OP_WRITE;
      r.alloc = 1'b0;
      r.wstrb = ($urandom_range(3) == 0) ? '1 : partial_strb();
    end else if (kind == GEN_PREFETCH) begin
      r.op = axl_pkg::AXL_OP_PREFETCH;
    end else if (kind == GEN_ATOMIC) begin
      make_atomic(r, line);
    end else if (kind == GEN_SPM) begin
      make_spm(r);
    end else begin
      make_maint(r, line);
    end
    if (r.op != axl_pkg::AXL_OP_WRITE && r.op != axl_pkg::AXL_OP_SPM_WRITE &&
        r.op != axl_pkg::AXL_OP_ATOMIC) begin
      r.wdata = '0;
    end
    return r;
  endfunction

endclass

`endif  // TB_AXL_BANK_REQ_GEN_SVH
