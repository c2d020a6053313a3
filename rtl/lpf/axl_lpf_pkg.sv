// List prefetcher records and constants (doc/lpf.rst): list format, engine sizes, and the
// records of the unit's ports (configuration, command, status, bank event, PMU events).
package axl_lpf_pkg;

  // ---------------------------------------------------------------------------------------------
  // Unit sizes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MaxEngines = 4;  // list engines at most
  localparam int unsigned EngW = 2;  // engine index width in request tags
  localparam int unsigned MatchWindow = 8;  // entries compared with each event
  localparam int unsigned MaxDepth = 16;  // largest prefetch depth, entries beyond the match
  localparam int unsigned DepthW = 5;  // width of a depth, 0 to MaxDepth
  localparam int unsigned PfSlots = 16;  // prefetches in flight per engine
  localparam int unsigned TagIdxW = 4;  // slot index width in request tags
  localparam int unsigned RingEntries = 32;  // decoded entries held per engine
  localparam int unsigned ListRdLines = 2;  // list lines read ahead per engine
  localparam int unsigned ListWrLines = 2;  // record buffer lines per engine
  localparam int unsigned OccW = 5;  // count of events in an engine's intake and E1, E2

  // ---------------------------------------------------------------------------------------------
  // List format
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EntryW = 24;  // list entry: line address minus the window's first line
  localparam int unsigned EntryBytes = EntryW / 8;
  localparam int unsigned EntriesPerLine = 21;  // entries in bytes 0 to 62 of a list line
  localparam int unsigned HdrByte = 63;  // byte of the line header
  localparam int unsigned CountW = 5;  // header bits 4:0: valid entries, 0 to 21
  localparam int unsigned HdrEndBit = 7;  // header bit 7: last line of the list
  localparam int unsigned SlotW = 5;  // entry index within a line
  localparam int unsigned ListLenW = 16;  // list length and line index width, in lines
  localparam int unsigned PageOffW = 12;  // 4 KiB pages
  localparam int unsigned PageW = axl_pkg::AddrW - PageOffW;  // page number width
  localparam int unsigned LinesPerPageW = PageOffW - axl_pkg::OffW;  // line-in-page bits
  localparam int unsigned WinPagesW = EntryW - LinesPerPageW;  // window size width, pages
  localparam int unsigned WinMaxPages = 1 << WinPagesW;  // largest window: 2^18 pages
  localparam int unsigned RecCountW = 24;  // recorded entries counter width (saturating)
  localparam logic [ListLenW-1:0] LenOne = 1;  // typed one of a list line index
  localparam logic [SlotW-1:0] SlotOne = 1;  // typed one of an entry index
  localparam logic [axl_pkg::LineAddrW-1:0] LineOne = 1;  // typed one of a line address

  // The list hint: AxUSER[4:3] = 2'b11, the code the stream prefetcher treats as normal.
  localparam axl_pkg::axl_pf_hint_e LpfHint = axl_pkg::AXL_PF_RSVD;

  // The unit's crossbar source; axl_pkg's axl_src_e gets this value at integration.
  localparam axl_pkg::axl_src_e AXL_SRC_LPF = axl_pkg::axl_src_e'(3'd6);

  // ---------------------------------------------------------------------------------------------
  // Commands, modes, states, refusals, errors
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LPF_MODE_RECORD        = 2'd0,  // record into lbuf[sel]
    LPF_MODE_REPLAY        = 2'd1,  // replay lbuf[sel]
    LPF_MODE_REPLAY_RECORD = 2'd2,  // replay lbuf[sel], record into lbuf[!sel]; sel flips at STOP
    LPF_MODE_RSVD          = 2'd3   // refused
  } axl_lpf_mode_e;

  typedef enum logic [2:0] {
    LPF_CMD_NONE    = 3'd0,  // no effect
    LPF_CMD_START   = 3'd1,  // start a pass (IDLE, ERROR)
    LPF_CMD_STOP    = 3'd2,  // end the pass (RUN, PAUSED; no effect in IDLE)
    LPF_CMD_PAUSE   = 3'd3,  // pause (RUN)
    LPF_CMD_RESUME  = 3'd4,  // resume (PAUSED)
    LPF_CMD_RESTORE = 3'd5   // load a saved position, then PAUSED (IDLE, ERROR, PAUSED)
  } axl_lpf_cmd_e;

  typedef enum logic [2:0] {
    LPF_ST_IDLE     = 3'd0,  // no pass
    LPF_ST_RUN      = 3'd1,  // taking events, issuing
    LPF_ST_PAUSING  = 3'd2,  // PAUSE taken, requests still in flight
    LPF_ST_PAUSED   = 3'd3,  // quiet; the status holds the saved state
    LPF_ST_STOPPING = 3'd4,  // STOP taken, end mark or requests still in flight
    LPF_ST_ERROR    = 3'd5   // stopped by a list error; err and err_line hold it
  } axl_lpf_state_e;

  typedef enum logic [2:0] {
    LPF_REF_NONE   = 3'd0,  // the last command was taken
    LPF_REF_STATE  = 3'd1,  // command not taken in this state
    LPF_REF_MODE   = 3'd2,  // reserved mode
    LPF_REF_PORT   = 3'd3,  // bound port at or above NumPorts
    LPF_REF_WINDOW = 3'd4,  // win_hi below win_lo, or more than WinMaxPages pages
    LPF_REF_LEN    = 3'd5,  // a used list buffer of length zero
    LPF_REF_ALIGN  = 3'd6,  // a used list buffer base not line aligned
    LPF_REF_SPAN   = 3'd7   // a used buffer across the scratchpad window edge or the map's end
  } axl_lpf_refuse_e;

  typedef enum logic [2:0] {
    LPF_ERR_NONE      = 3'd0,
    LPF_ERR_RD_RESP   = 3'd1,  // list read answered SLVERR or DECERR
    LPF_ERR_RD_POISON = 3'd2,  // list read with a poisoned word
    LPF_ERR_WR_RESP   = 3'd3,  // list write answered SLVERR or DECERR
    LPF_ERR_FORMAT    = 3'd4,  // list line header: count above 21, or 0 without end
    LPF_ERR_SPM_SLOT  = 3'd5   // list line in a scratchpad slot beyond the scratchpad ways
  } axl_lpf_err_e;

  // ---------------------------------------------------------------------------------------------
  // Port records
  // ---------------------------------------------------------------------------------------------
  // One list buffer: len lines from the line-aligned byte address base.
  typedef struct packed {
    logic [axl_pkg::AddrW-1:0] base;  // byte address of list line 0 (bits 5:0 zero)
    logic [ListLenW-1:0]       len;   // lines, 1 to 65,535
  } axl_lpf_buf_t;

  // Configuration of one engine (register block -> unit).
  typedef struct packed {
    logic [axl_pkg::PortW-1:0] port;     // bound subordinate port
    logic                      part_en;  // bind the partition too
    logic [axl_pkg::PartW-1:0] part;     // bound partition; partition of list requests
    logic [PageW-1:0]          win_lo;   // first page of the window (address bits 39:12)
    logic [PageW-1:0]          win_hi;   // last page of the window, inclusive
    axl_lpf_buf_t [1:0]        lbuf;     // the two list buffers
    logic [DepthW-1:0]         depth;    // prefetch depth, entries; 0: no prefetch; >16: 16
    logic                      alloc;    // list reads and writes allocate in the cache
    logic [2:0]                prot;     // AxPROT of list reads and writes
  } axl_lpf_cfg_t;

  // Command of one engine (strobe cmd_valid_i, no ready).
  typedef struct packed {
    axl_lpf_cmd_e        op;
    axl_lpf_mode_e       mode;       // START, RESTORE
    logic                sel;        // START, RESTORE: buffer replayed (or recorded in RECORD)
    logic [ListLenW-1:0] play_line;  // RESTORE: list line of the next unmatched entry
    logic [SlotW-1:0]    play_slot;  // RESTORE: its entry index in that line
    logic [ListLenW-1:0] rec_line;   // RESTORE: next list line to write
  } axl_lpf_cmd_t;

  // Status of one engine (unit -> register block), from flops.
  typedef struct packed {
    axl_lpf_state_e                state;
    axl_lpf_mode_e                 mode;       // mode of the pass
    logic                          sel;        // buffer of the current (latest) list
    logic                          busy;       // a request in flight or waiting to be sent
    logic                          ready;      // the first entries are loaded
    logic                          play_end;   // the match pointer passed the list's end
    logic                          rec_ovf;    // an entry found the list full; recording stopped
    logic [ListLenW-1:0]           play_line;  // position of the next unmatched entry: line
    logic [SlotW-1:0]              play_slot;  // and entry index in it
    logic [ListLenW-1:0]           rec_line;   // next list line to write
    logic [RecCountW-1:0]          rec_count;  // entries recorded since START or RESTORE
    axl_lpf_refuse_e               refused;    // reason of the last refused command
    axl_lpf_err_e                  err;        // first list error of the pass
    logic [axl_pkg::LineAddrW-1:0] err_line;   // line address of the list line in error
  } axl_lpf_status_t;

  // Bank event: the stream prefetcher's record plus the requester and a write flag.
  typedef struct packed {
    axl_pkg::axl_pf_event_t pf;     // kind, line, partition, hint
    axl_pkg::axl_src_e      src;    // requester of the demand access
    logic                   write;  // the access is a write or an atomic
  } axl_lpf_event_t;

  // Performance-monitor strobes of one engine.
  typedef struct packed {
    logic pf_issued;   // list prefetch handed to the crossbar
    logic pf_useful;   // PF_HIT event matched an entry the engine had issued
    logic pf_late;     // INFLIGHT_HIT event matched an entry the engine had issued
    logic pf_dropped;  // list prefetch answered with pf_drop
    logic match;       // replay: event matched an entry of the window
    logic match_miss;  // replay: event matched none
    logic rec;         // entry recorded
    logic list_rd;     // list read handed to the crossbar
    logic list_wr;     // list write handed to the crossbar
    logic evt_drop;    // event lost at a full intake FIFO
  } axl_lpf_pmu_t;

  // ---------------------------------------------------------------------------------------------
  // Records inside the unit
  // ---------------------------------------------------------------------------------------------
  // An event of one engine after intake (stages E1 and E2).
  typedef struct packed {
    axl_pkg::axl_pf_event_e    kind;
    logic                      gen;    // command generation at the event's strobe
    logic                      write;  // write or atomic: matched, not recorded
    logic [axl_pkg::PartW-1:0] part;
    logic [EntryW-1:0]         value;  // entry value of the event's line
  } axl_lpf_evt_t;

  // One decoded list entry in an engine's ring.
  typedef struct packed {
    logic [EntryW-1:0]         value;  // entry value
    logic [axl_pkg::BankW-1:0] bank;   // bank of its line under the hash
    logic                      spm;    // its line is in the scratchpad window: not prefetched
    logic [ListLenW-1:0]       line;   // its position: list line
    logic [SlotW-1:0]          slot;   // and entry index in that line
  } axl_lpf_ring_t;

  typedef enum logic [1:0] {
    LPF_REQ_PF = 2'd0,  // prefetch
    LPF_REQ_RD = 2'd1,  // list read
    LPF_REQ_WR = 2'd2   // list write
  } axl_lpf_req_kind_e;

  // A request of one engine toward the unit's output register (every field but the data).
  typedef struct packed {
    axl_lpf_req_kind_e             kind;
    axl_pkg::axl_op_e              op;
    logic [axl_pkg::LineAddrW-1:0] line;        // line address
    logic [TagIdxW-1:0]            idx;         // slot of the request (tag bits 3:0)
    logic [axl_pkg::PartW-1:0]     part;
    logic                          alloc;
    logic [2:0]                    prot;
    logic                          bank_valid;  // scratchpad access: explicit bank and way
    logic [axl_pkg::BankW-1:0]     bank;        // bank (prefetch: its credit bank)
    logic [axl_pkg::WayW-1:0]      way;
  } axl_lpf_req_t;

endpackage
