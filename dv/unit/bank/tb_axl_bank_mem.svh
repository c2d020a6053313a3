// Memory side shared by the bank unit testbench bodies: the refill beats of the DRAM model on
// the fill beat interface (doc/mem_mgr.rst, "Fill beat interface") and the write-back
// acknowledgements. Included inside a body module after tb_axl_bank_dut.svh; the body declares
// cycle and fail(), calls bm_drive() and ack_drive() on the falling edge, bm_start() at a refill
// handshake and bm_clear() at a reset, and takes the completed refills from bm_done.
//
// Beats: a refill accepted at its handshake returns its line as MemBeats beats in WRAP order
// from the critical beat (the beat of refill_o.addr's byte offset), the first one bm_first_lo to
// bm_first_hi cycles after the handshake, each further one bm_gap_lo to bm_gap_hi cycles after
// the previous beat of the same refill (0: the next cycle), and a refill's first beat no sooner
// than bm_between_lo to bm_between_hi cycles after the last beat of the refill before it (0:
// back to back). At most one beat per cycle, always
// taken (no ready). With bm_interleave set, one of the refills that have a beat due is taken at
// random in every cycle, so that beats of different MSHRs interleave and refills complete out
// of order, as AXI4 read data of different IDs may; otherwise the oldest refill sends every
// beat before the next one starts (in-order return). bm_idle_pct is the chance of a cycle
// without a beat while one is due; bm_hold holds every beat. Each beat carries its own RRESP
// (rresp[], in arrival order) merged with those of the earlier beats of its refill, and the
// poison flags of its 64-bit words.
`ifndef TB_AXL_BANK_MEM_SVH
`define TB_AXL_BANK_MEM_SVH

localparam int unsigned MemBeats = cfg_mem_beats(Cfg);  // beats per line
localparam int unsigned BeatBits = Cfg.MemDataW;
localparam int unsigned BeatBytes = Cfg.MemDataW / 8;
localparam int unsigned BeatWords = Cfg.MemDataW / 64;  // 64-bit words per beat
localparam int unsigned BeatPoisonW = MaxMemDataW / 64;  // poison flags of the record

// One refill whose beats are being returned, or were (bm_done).
typedef struct {
  logic [MshrIdxW-1:0]     mshr;
  logic [LineAddrW-1:0]    line;
  logic [OffW-1:0]         off;              // byte offset of refill_o.addr
  int unsigned             crit;             // critical beat: position of the first beat
  logic [LineBits-1:0]     data;
  logic [WordsPerLine-1:0] poison;
  axl_resp_e               rresp[MemBeats];  // RRESP of the n-th beat sent
  axl_resp_e               merged;           // response merged over the beats sent
  int unsigned             sent;             // beats sent
  longint                  due;              // earliest cycle of the next beat
  int unsigned             gap_lo;           // cycles between two beats of this refill
  int unsigned             gap_hi;
  longint                  t_ref;            // refill handshake
  longint                  t_pos[MemBeats];  // cycle in which each line position arrived
  longint                  t_last;           // cycle of the last beat
  int unsigned             n_early;          // reads answered before the last beat (body)
} bm_rf_t;

// A write-back waiting for its acknowledgement.
typedef struct {
  logic [WbIdxW-1:0]    wb;
  logic [LineAddrW-1:0] line;
  axl_resp_e            resp;
  longint               due;
} ack_rec_t;

bm_rf_t bm_act[int unsigned];  // refills with beats to send, by MSHR index
int unsigned bm_order[$];  // MSHR indices of bm_act in handshake order
bm_rf_t bm_done[$];  // refills whose last beat was sent, oldest first
bit bm_hold;
bit bm_interleave;
int unsigned bm_idle_pct;
int unsigned bm_first_lo;
int unsigned bm_first_hi;
int unsigned bm_gap_lo;
int unsigned bm_gap_hi;
int unsigned bm_between_lo;
int unsigned bm_between_hi;
longint bm_start_ok;  // earliest cycle of a refill's first beat
longint bm_n_beats;
longint bm_n_switch;  // beats of another refill than the previous beat's, mid-line
int unsigned bm_prev_mshr;
bit bm_prev_mid;  // the previous beat was not the last of its refill

ack_rec_t ack_q[$];
ack_rec_t ack_cur;
bit ack_hold;  // acknowledgements held while set
bit ack_in_order;  // acknowledge in handshake order, else any due one at random
int unsigned ack_pct;  // chance of an acknowledgement in a cycle when one is due

function automatic axl_resp_e bm_merge(axl_resp_e a, axl_resp_e b);
  if (a == AXL_RESP_DECERR || b == AXL_RESP_DECERR) return AXL_RESP_DECERR;
  if (a == AXL_RESP_SLVERR || b == AXL_RESP_SLVERR) return AXL_RESP_SLVERR;
  return AXL_RESP_OKAY;
endfunction

// Beat of a byte offset of the line.
function automatic int unsigned bm_beat_of(logic [OffW-1:0] off);
  return 32'(off) / BeatBytes;
endfunction

// Beats (line positions) holding a word of `words`.
function automatic logic [MemBeats-1:0] bm_beats_of(logic [WordsPerLine-1:0] words);
  logic [MemBeats-1:0] b;
  b = '0;
  for (int unsigned w = 0; w < WordsPerLine; w++) if (words[w]) b[w/BeatWords] = 1'b1;
  return b;
endfunction

// A refill accepted at the refill handshake: its line `data` with `poison`, answered OKAY on
// every beat, or with `bad` with SLVERR or DECERR on one to all of its beats (the data of those
// beats random, the others the line's).
function automatic void bm_start(logic [MshrIdxW-1:0] mshr, logic [LineAddrW-1:0] line,
                                 logic [OffW-1:0] off, logic [LineBits-1:0] data,
                                 logic [WordsPerLine-1:0] poison, bit bad);
  bm_rf_t r;
  r.mshr = mshr;
  r.line = line;
  r.off = off;
  r.crit = bm_beat_of(off);
  r.data = data;
  r.poison = poison;
  for (int unsigned i = 0; i < MemBeats; i++) begin
    r.rresp[i] = AXL_RESP_OKAY;
    r.t_pos[i] = -1;
  end
  if (bad) begin
    int unsigned n;
    n = $urandom_range(MemBeats, 1);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned i;
      i = $urandom_range(MemBeats - 1);
      r.rresp[i] = ($urandom_range(1) == 0) ? AXL_RESP_SLVERR : AXL_RESP_DECERR;
      for (int unsigned j = 0; j < BeatBits / 32; j++) begin
        r.data[BeatBits*((r.crit+i)%MemBeats)+32*j+:32] = $urandom();
      end
    end
  end
  r.merged = AXL_RESP_OKAY;
  r.sent = 0;
  r.due = cycle + longint'($urandom_range(bm_first_hi, bm_first_lo));
  r.gap_lo = bm_gap_lo;
  r.gap_hi = bm_gap_hi;
  r.t_ref = cycle;
  r.t_last = -1;
  r.n_early = 0;
  if (bm_act.exists(32'(mshr))) fail($sformatf("testbench: MSHR %0d has beats outstanding", mshr));
  bm_act[32'(mshr)] = r;
  bm_order.push_back(32'(mshr));
endfunction

// The beat of this cycle, on the falling edge.
function automatic void bm_drive();
  int unsigned due [$];
  int unsigned m;
  int unsigned pos;
  fill_beat_valid = 1'b0;
  fill_beat = '0;
  if (bm_hold || bm_order.size() == 0) return;
  if (bm_interleave) begin
    foreach (bm_order[i]) begin
      int unsigned k;
      k = bm_order[i];
      if (bm_act[k].due <= cycle && (bm_act[k].sent > 0 || bm_start_ok <= cycle)) due.push_back(k);
    end
  end else if (bm_act[bm_order[0]].due <= cycle &&
               (bm_act[bm_order[0]].sent > 0 || bm_start_ok <= cycle)) begin
    due.push_back(bm_order[0]);
  end
  if (due.size() == 0 || $urandom_range(99) < bm_idle_pct) return;
  m = due[$urandom_range(unsigned'(due.size())-1)];
  pos = (bm_act[m].crit + bm_act[m].sent) % MemBeats;
  bm_act[m].merged = bm_merge(bm_act[m].merged, bm_act[m].rresp[bm_act[m].sent]);
  fill_beat_valid = 1'b1;
  fill_beat.mshr = bm_act[m].mshr;
  fill_beat.beat = MemBeatW'(pos);
  fill_beat.data = MaxMemDataW'(bm_act[m].data[BeatBits*pos+:BeatBits]);
  fill_beat.poison = BeatPoisonW'(bm_act[m].poison[BeatWords*pos+:BeatWords]);
  fill_beat.resp = bm_act[m].merged;
  fill_beat.last = (bm_act[m].sent == MemBeats - 1);
  if (bm_prev_mid && m != bm_prev_mshr) bm_n_switch++;
  bm_prev_mshr = m;
  bm_prev_mid  = !fill_beat.last;
  bm_n_beats++;
  bm_act[m].t_pos[pos] = cycle;
  bm_act[m].sent++;
  bm_act[m].due = cycle + 1 + longint'($urandom_range(bm_act[m].gap_hi, bm_act[m].gap_lo));
  if (fill_beat.last) begin
    int unsigned k[$];
    bm_act[m].t_last = cycle;
    bm_start_ok = cycle + 1 + longint'($urandom_range(bm_between_hi, bm_between_lo));
    bm_done.push_back(bm_act[m]);
    bm_act.delete(m);
    k = bm_order.find_first_index(x) with (x == m);
    bm_order.delete(k[0]);
  end
endfunction

// Everything in flight is lost at a reset.
function automatic void bm_clear();
  bm_act.delete();
  bm_order.delete();
  bm_done.delete();
  bm_prev_mid = 1'b0;
  ack_q.delete();
  fill_beat_valid = 1'b0;
  fill_beat = '0;
endfunction

function automatic void bm_init();
  bm_clear();
  bm_hold = 1'b0;
  bm_interleave = 1'b1;
  bm_idle_pct = 0;
  bm_first_lo = 1;
  bm_first_hi = 8;
  bm_gap_lo = 0;
  bm_gap_hi = 0;
  bm_between_lo = 0;
  bm_between_hi = 0;
  bm_start_ok = 0;
  bm_n_beats = 0;
  bm_n_switch = 0;
  bm_prev_mshr = 0;
  ack_hold = 1'b0;
  ack_in_order = 1'b0;
  ack_pct = 100;
  ack_cur.wb = '0;
  ack_cur.line = '0;
  ack_cur.resp = AXL_RESP_OKAY;
  ack_cur.due = 0;
endfunction

// The acknowledgement of this cycle, on the falling edge: one due write-back, in handshake
// order or any of them.
function automatic void ack_drive();
  wb_ack_valid = 1'b0;
  if (!ack_hold && ack_q.size() > 0 && $urandom_range(99) < ack_pct) begin
    int unsigned due[$];
    if (ack_in_order) begin
      if (ack_q[0].due <= cycle) due.push_back(0);
    end else begin
      foreach (ack_q[i]) if (ack_q[i].due <= cycle) due.push_back(unsigned'(i));
    end
    if (due.size() > 0) begin
      int unsigned i;
      i = due[$urandom_range(unsigned'(due.size())-1)];
      ack_cur = ack_q[i];
      ack_q.delete(i);
      wb_ack_valid = 1'b1;
    end
  end
  wb_ack.wb   = ack_cur.wb;
  wb_ack.resp = ack_cur.resp;
endfunction

`endif  // TB_AXL_BANK_MEM_SVH
