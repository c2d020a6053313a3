// Private types of the cache bank: the operation carried through the pipeline, the S3 decision,
// the decoded tag entry and an MSHR target.
//
// Every record has fixed widths (line address, way and MSHR index at their record widths) so that
// one definition serves every configuration; the units extract the set and tag fields with the
// Cfg-derived widths of axl_pkg. doc/bank.rst describes each field and when it is used.
package axl_bank_pkg;

  import axl_pkg::*;

  // Kind of a pipeline operation.
  typedef enum logic [2:0] {
    AXL_BK_REQ   = 3'd0,  // request from req_i (through the request window)
    AXL_BK_FILL  = 3'd1,  // install of an MSHR's line (refill data or a full-line write)
    AXL_BK_TGT   = 3'd2,  // answer to a secondary read target of an installed line
    AXL_BK_SCRUB = 3'd3,  // patrol scrub step: check the tags of a set and the line of one way
    AXL_BK_MRSP  = 3'd4,  // answer to a clean whose write-back the memory side acknowledged
    AXL_BK_CRIT  = 3'd5   // answer to an MSHR's primary read once its needed words arrived
  } axl_bk_kind_e;

  localparam int unsigned WinDepth = 4;  // request window entries
  localparam int unsigned WinIdxW = 2;  // request window index width
  localparam int unsigned RspDepth = 6;  // response queue entries (S1 to S5 in flight, plus one)
  localparam int unsigned MaxTgt = MshrTargets + 1;  // targets per MSHR: primary + secondary
  localparam int unsigned TgtCntW = 3;  // target count width (0 to MaxTgt)
  localparam int unsigned MaxWait = 8;  // wait table entries at most
  localparam int unsigned WaitIdxW = 3;  // wait table index width (MaxWait)
  localparam int unsigned MaxWmb = 4;  // write merge buffer entries at most

  // The functions below read only the fields they name of the configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  // Wait table entries (doc/bank.rst, "Wait table", "Size"): one per MSHR, at most MaxWait.
  // A parked request waits for an install, a free MSHR or a free write-back or merge-buffer
  // entry; with every MSHR busy each refill frees at most one MSHR, so more parked requests
  // than MSHRs replay only to park again. Gateway 8, smoke point 8, Controller 4.
  function automatic int unsigned wait_depth(axl_cfg_t c);
    return (c.NumMshr < MaxWait) ? c.NumMshr : MaxWait;
  endfunction

  // Write merge buffer entries (doc/bank.rst, "Write merge buffer"): three cover the writes in
  // S4, S5 and S6 that the S3 check reserves, so that atomics to one line pass one per two
  // cycles and a write hit passes S3 while an older result waits for its drain; a fourth
  // absorbs the write hits of more than two ports arriving in consecutive cycles. Gateway 4,
  // smoke point 4, Controller 3.
  function automatic int unsigned wmb_depth(axl_cfg_t c);
    return (c.NumPorts > 2) ? MaxWmb : MaxWmb - 1;
  endfunction

  // Atomic misses tracked at once (doc/bank.rst, "Atomics", "Miss"): a quarter of the MSHRs,
  // at least two, so that atomic misses to different lines overlap while reads and prefetches
  // keep most MSHRs. Gateway 4, smoke point 2, Controller 2.
  function automatic int unsigned amo_miss_depth(axl_cfg_t c);
    return (c.NumMshr / 4 > 2) ? c.NumMshr / 4 : 2;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned LineWordW = $clog2(WordsPerLine);  // 64-bit word index in a line

  // Write data store entries: one per request that can hold one at a time, the window's, S4's,
  // S5's and the wait table's (doc/bank.rst, "Write data store"): 14 on Gateway and the smoke
  // point, 10 on Controller.
  localparam int unsigned WdsIdxW = ReqWdIdxW;  // write data store index width in records
  function automatic int unsigned wds_depth(axl_cfg_t c);
    return WinDepth + 2 + wait_depth(c);
  endfunction

  // Operations whose request carries write data, strobes or a compare value.
  function automatic logic bk_has_data(axl_op_e op);
    return op_has_data(op);
  endfunction

  // Request record inside the bank: the command of axl_pkg (axl_req_cmd_t), whose wd (the write
  // data store entry) and full_line (every strobe set) the bank fills in at acceptance; the
  // write data, strobes and compare value are kept in the write data store.
  typedef axl_req_cmd_t axl_bk_req_t;

  // Write data store word: the data part of the request.
  typedef axl_req_data_t axl_bk_wd_t;

  // Bits of axl_req_t that axl_bk_req_t leaves in the write data store.
  localparam int unsigned WdsDataW = $bits(axl_req_data_t);

  // The bank's record of a request accepted on req_i with store entry wd.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic axl_bk_req_t bk_req(axl_req_t r, logic [WdsIdxW-1:0] wd);
    axl_bk_req_t b;
    b           = req_cmd(r);
    b.wd        = wd;
    b.full_line = &r.wstrb;
    return b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The store word of a request.
  function automatic axl_bk_wd_t bk_wd(axl_req_t r);
    return req_data(r);
  endfunction

  // Wake-up reason of a parked request: the events after which it is replayed (none: it only
  // waits for the older parked requests of its line).
  typedef struct packed {
    logic line;  // install (FILL at S4) of its line
    logic set;   // install of a line of its set (set/way maintenance on a reserved way)
    logic fill;  // any install (an MSHR or a reserved way is freed)
    logic wb;    // a write-back entry is freed
    logic wmb;   // a merge-buffer entry is freed
    logic amo;   // an entry of the atomic unit's atomic miss table is free
  } axl_bk_wake_t;

  // Fill queue entry: an MSHR whose refill has completed (last beat) and its response. The line
  // is in the MSHR's line buffer.
  typedef struct packed {
    logic [MshrIdxW-1:0] mshr;
    axl_resp_e           resp;
  } axl_bk_fq_t;

  // Operation in the pipeline. `req` carries the request of a REQ (its data in the write data
  // store, entry `req.wd`); for FILL, TGT and CRIT its
  // `addr` holds the line address (offset zero) and, for TGT, `src`, `tag` and `op` of the
  // target (a CRIT reads its target from the MSHR at S4). A
  // REQ replayed from the wait table carries in `resp` the failed refill of a parked atomic.
  typedef struct packed {
    axl_bk_kind_e        kind;
    axl_bk_req_t         req;
    logic [MshrIdxW-1:0] mshr;       // FILL, CRIT: MSHR entry
    logic                self_fill;  // FILL: full-line write, no refill data
    axl_resp_e           resp;       // FILL, TGT: response of the refill
    logic [WayW-1:0]     way;        // TGT: way of the installed line; SCRUB: way to check
    logic [WinIdxW-1:0]  win;        // REQ: request window entry
    logic                replay;     // REQ: replayed from the wait table (entry `wt`)
    logic [WaitIdxW-1:0] wt;         // REQ: wait table entry of a replay
  } axl_bk_op_t;

  // Decoded tag entry; `line` is the full line address rebuilt from tag and set.
  typedef struct packed {
    logic                 valid;
    logic                 dirty;
    logic                 prefetched;  // filled by a prefetch, no demand hit yet
    logic [PartW-1:0]     part;        // partition that allocated the line
    logic [LineAddrW-1:0] line;
  } axl_bk_tag_t;

  // Target of an MSHR: a read (answered with the line) or a prefetch (answered without data).
  typedef struct packed {
    logic               is_pf;
    axl_src_e           src;
    logic [ReqTagW-1:0] tag;
    logic               exokay;  // exclusive read: its reservation was set at S3
  } axl_bk_tgt_t;

  // Action decided at S3.
  typedef enum logic [4:0] {
    AXL_ACT_NONE      = 5'd0,   // nothing (squashed, or a bubble)
    AXL_ACT_RD_HIT    = 5'd1,   // read the line, answer with it
    AXL_ACT_WR_HIT    = 5'd2,   // read the line, merge the write into the merge buffer, ack
    AXL_ACT_MERGE_RD  = 5'd3,   // add a read target to an MSHR
    AXL_ACT_MERGE_WR  = 5'd4,   // merge write bytes into an MSHR, ack
    AXL_ACT_ALLOC     = 5'd5,   // allocate an MSHR, evict the victim way
    AXL_ACT_WR_AROUND = 5'd6,   // push a non-allocating write into the write-back buffer, ack
    AXL_ACT_PF_DONE   = 5'd7,   // answer a prefetch at once (present, in flight or dropped)
    AXL_ACT_ERR_RSP   = 5'd8,   // answer with an error, no state change
    AXL_ACT_FILL      = 5'd9,   // install an MSHR's line, answer its primary target
    AXL_ACT_TGT       = 5'd10,  // read the installed line, answer a secondary target
    AXL_ACT_AMO       = 5'd11,  // read the line, answer with it, write the atomic's result
    AXL_ACT_MAINT     = 5'd12,  // clean and/or invalidate one line, answer when handed over
    AXL_ACT_SCRUB     = 5'd13,  // read the line of a scrub step, correct or report its errors
    AXL_ACT_MNT_RSP   = 5'd14,  // answer a clean once its write-back has been acknowledged
    AXL_ACT_SYNC      = 5'd15,  // barrier: answered once every earlier write-back is acknowledged
    AXL_ACT_CRIT      = 5'd16   // answer an MSHR's primary read from its line buffer (S4 only)
  } axl_bk_act_e;

  // Decision of S3, registered into S4 and S5.
  typedef struct packed {
    axl_bk_act_e          act;
    logic [WayW-1:0]      way;          // hit way, victim way, installed way
    logic                 upd;          // changes what a lookup of the set sees (set hazard)
    logic                 tag_we;       // write `tag_wr` into `way` at S4
    logic                 fix_we;       // no tag_we: write the corrected `tag_wr` into `fix_way`
    logic [WayW-1:0]      fix_way;      // way of a corrected tag entry
    axl_bk_tag_t          tag_wr;
    logic                 data_rd;      // S4 reads the line at {set, way}
    logic                 victim_wb;    // ALLOC: dirty victim, pushed at S5
    logic [LineAddrW-1:0] victim_line;
    logic                 need_refill;  // ALLOC: refill needed (not a full-line write)
    logic                 is_pf;        // ALLOC: opened by a prefetch
    logic [MshrIdxW-1:0]  mshr;         // MERGE_*: matching MSHR
    logic                 mshr_pf;      // MERGE_*: that MSHR was opened by a prefetch
    logic [MaxWb-1:0]     wb_match;     // ALLOC: write-back entries of the line not handed over
    logic                 plru_upd;     // make `way` most recently used at S4
    logic                 pf_hit;       // first demand hit of a prefetched line
    logic                 wmb_wr;       // S5 writes the merged line into the merge buffer
    logic                 wmb_drop;     // S5 drops the merge-buffer entry of {set, way}
    logic                 amo;          // S6 writes the atomic's result into the merge buffer
    logic                 wb_push;      // S5 pushes into the write-back buffer
    logic                 rsp;          // S5 answers
    axl_resp_e            rsp_resp;     // response code when known at S3
    logic                 exokay;       // answer rsp.exokay (exclusive read set, write passed)
    logic                 pf_drop;      // PF_DONE of a prefetch dropped without a fill
    logic                 occ_dec;      // a valid line leaves the cache at S4 (victim, inval)
    logic [PartW-1:0]     occ_part;     // its partition
  } axl_bk_dec_t;

  // Write-back buffer push. A clean (maintenance) that pushes its line is answered only when
  // the memory side acknowledges that write-back: `rsp` marks such a push, `tag` and `op` are
  // the maintenance request's, returned in its response.
  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [LineBits-1:0]  data;
    logic [LineBytes-1:0] strb;
    logic                 rsp;
    logic [ReqTagW-1:0]   tag;
    axl_op_e              op;
  } axl_bk_wb_push_t;

  // Maintenance response owed by the write-back buffer: the tag and operation of a clean whose
  // write-back was acknowledged, or of a SYNC whose write-backs all were, with the response of
  // that acknowledgement (the first error among them for a SYNC); a failed write-back is also
  // reported by its error record (AXL_ERR_MEM_WRITE).
  typedef struct packed {
    logic [ReqTagW-1:0] tag;
    axl_op_e            op;
    axl_resp_e          resp;
  } axl_bk_mrsp_t;

endpackage
