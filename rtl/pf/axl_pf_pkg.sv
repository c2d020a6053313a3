// Private types and constants of the stream prefetcher (axl_pf and its submodules).
//
// A stream is trained inside one 4 KiB page: the table entry holds the page number, the demand
// pointer and the next line to prefetch as line offsets, and the signed stride. The prefetch
// pointer of a confirmed ascending stream may be in the page after the entry's page (crossed),
// never further. doc/pf.rst describes every field and rule.
package axl_pf_pkg;

  import axl_pkg::*;

  localparam int unsigned PageBytes = 4096;  // a stream trains inside one page
  localparam int unsigned PageLines = PageBytes / LineBytes;  // 64 lines per page
  localparam int unsigned PageOffW = $clog2(PageLines);  // line offset within a page
  localparam int unsigned PageW = LineAddrW - PageOffW;  // page number width
  localparam int unsigned DepthW = 7;  // depth and budget counts, 0 to 64 lines
  localparam int unsigned MinDepth = 1;  // depth never stolen below this
  localparam int unsigned MaxStride = 8;  // largest stride detected, lines, either direction
  localparam int unsigned StrideW = 5;  // signed stride, -8 to +8
  localparam int unsigned DistW = PageOffW + 2;  // signed distance of two offsets, with carry
  localparam int unsigned CrossWin = MaxStride;  // lines at each side of a page crossing
  localparam int unsigned BackWin = MaxStride;  // a demand miss this far behind restarts training
  localparam int unsigned EvtFifoDepth = 2;  // event queue per bank
  localparam int unsigned MaxDepthCap = 32;  // depth of one stream never exceeds this
  // Cycles from the issue of a prefetch until its line is resident and the demand can hit it:
  // the 100-cycle memory of the specification plus request, refill, fill and install in the
  // bank and the event and issue path here. A stream whose lines come every g cycles starts at
  // 1 + floor(PfLat / g) lines of depth.
  localparam int unsigned PfLat = 160;
  localparam int unsigned AgeW = 8;  // cycles since a stream's first event, saturating
  localparam axl_csr_t CsrZero = '0;  // gives the widths of the register fields read here
  localparam int unsigned CsrReserveW = $bits(CsrZero.pf_mshr_reserve);  // pf_mshr_reserve
  localparam int unsigned CsrStreamsW = $bits(CsrZero.pf_streams);  // pf_streams
  // A dropped line is issued again at most this often, then abandoned: the bank also drops for
  // good (no victim way, or the partition's ways all given to the scratchpad).
  localparam int unsigned MaxReissue = 3;
  localparam int unsigned ReissueW = $clog2(MaxReissue + 1);  // re-issue count, 0 to MaxReissue

  // One entry of the stream table.
  typedef struct packed {
    logic                valid;    // entry holds a stream
    logic                conf;     // confirmed: the stride is known
    logic                crossed;  // the prefetch pointer is in the page after page
    logic                done;     // the prefetch pointer has left the pages it may issue in
    logic [PageW-1:0]    page;     // page number (line address bits above the offset)
    logic [PageOffW-1:0] last;     // demand pointer: latest line offset seen ahead
    logic [PageOffW-1:0] next;     // next line offset to prefetch, in page + crossed
    logic [StrideW-1:0]  stride;   // two's complement line distance of consecutive lines;
                                   // +1 while not confirmed
    logic [DepthW-1:0]   depth;    // steps the stream may run ahead of its demand pointer
    logic [DepthW-1:0]   need;     // depth its own rate needs (set on ALLOC and confirmation)
    logic [AgeW-1:0]     age;      // cycles since the first event, saturating
    logic [PartW-1:0]    part;     // partition of the training access
    axl_pf_hint_e        hint;     // AXL_PF_NORMAL or AXL_PF_AGGRESSIVE
  } axl_pf_stream_t;

  // A training event after the intake stage: line split into page and offset, hint normalized
  // (reserved -> normal). No arithmetic on the page: the match stage tests page + 1 without an
  // adder.
  typedef struct packed {
    axl_pf_event_e       kind;
    logic [PageW-1:0]    page;
    logic [PageOffW-1:0] off;
    logic [PartW-1:0]    part;
    axl_pf_hint_e        hint;
  } axl_pf_evt_t;

  // Action of the update stage on its destination entry.
  typedef enum logic [1:0] {
    AXL_PFA_SAME  = 2'd0,  // event in the page of an existing stream
    AXL_PFA_CONT  = 2'd1,  // event at the start of the page after a stream's page
    AXL_PFA_ALLOC = 2'd2,  // demand miss without a stream: new stream in the victim entry
    AXL_PFA_RSVD  = 2'd3   // not used
  } axl_pf_act_e;

  // The fields of a prefetch request that vary, as held in the issue unit's output register;
  // the request record is built from them with its constant fields (AXL_OP_PREFETCH,
  // AXL_SRC_PF, alloc set, every other field zero) at the output.
  typedef struct packed {
    logic [LineAddrW-1:0] line;     // line address
    logic [ReqTagW-1:0]   tag;      // budget slot
    logic [PartW-1:0]     part;     // partition of the stream
    axl_pf_hint_e         pf_hint;  // hint of the stream
  } axl_pf_req_t;

endpackage
