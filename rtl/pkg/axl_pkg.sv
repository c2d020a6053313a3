// Axial-L2C shared definitions: configuration, derived widths, and the records exchanged
// between units.
//
// Every unit takes one parameter `Cfg` of type axl_cfg_t and derives its widths from it with
// the functions below. The records between units have fixed widths (line size, address width,
// requester tags) so that one definition serves every configuration; a field that a
// configuration does not use is driven to zero. doc/architecture.rst describes each record and
// the handshake that carries it.
package axl_pkg;

  // ---------------------------------------------------------------------------------------------
  // Fixed architectural constants
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AddrW = 40;  // AXI address width, subordinate and manager ports
  localparam int unsigned IdW = 6;  // AXI ID width of every subordinate port
  localparam int unsigned MemIdW = 6;  // AXI ID width of every manager port
  localparam int unsigned UserW = 5;  // AxUSER: [2:0] partition ID, [4:3] prefetch hint
  localparam int unsigned QosW = 4;  // AxQOS
  localparam int unsigned AtopW = 6;  // AWATOP
  localparam int unsigned LineBytes = 64;  // cache line size
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned OffW = $clog2(LineBytes);  // byte offset within a line
  localparam int unsigned LineAddrW = AddrW - OffW;  // line address width
  localparam int unsigned WordsPerLine = LineBits / 64;  // 64-bit ECC words per line
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned MaxBanks = 4;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned MaxParts = 8;
  localparam int unsigned MaxMemPorts = 2;
  localparam int unsigned MaxMemDataW = 128;  // widest manager data bus
  localparam int unsigned MemBeatW = 3;  // beat index within a line (8 beats of 64 bits at most)
  localparam int unsigned PartW = 3;  // partition ID width
  localparam int unsigned WayW = 4;  // way index width in records (MaxWays)
  localparam int unsigned BankW = 2;  // bank index width in records (MaxBanks)
  localparam int unsigned PortW = 2;  // port index width (MaxPorts)
  localparam int unsigned ReqTagW = 6;  // requester tag: reorder slot, write slot, prefetch slot
  localparam int unsigned MaxMshr = 16;
  localparam int unsigned MshrIdxW = 4;  // MSHR index width in records
  localparam int unsigned MaxWb = 8;  // write-back data entries per bank
  localparam int unsigned MaxWbOut = 16;  // write-backs outstanding per bank (cfg_wb_out)
  localparam int unsigned WbIdxW = 4;  // write-back record index width in records (MaxWbOut)
  localparam int unsigned PortRdOutstanding = 32;  // reads outstanding per subordinate port
  localparam int unsigned PortWrOutstanding = 16;  // writes outstanding per subordinate port
  localparam int unsigned ExclReservations = 8;  // exclusive monitor entries per port
  localparam int unsigned ExclSlotW = 3;  // reservation slot index width (ExclReservations)
  localparam int unsigned MshrTargets = 4;  // secondary targets per MSHR entry
  localparam int unsigned MaintQueueDepth = 4;  // maintenance command queue
  localparam int unsigned ApbAddrW = 12;  // APB address width (4 KiB register window)
  localparam int unsigned PmuCounters = 8;  // programmable performance counters

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned NumPorts;     // AXI4 subordinate ports, 1 to 4
    int unsigned PortDataW;    // subordinate data width in bits, 64 or 128
    int unsigned NumMemPorts;  // AXI4 manager ports, 1 or 2
    int unsigned MemDataW;     // manager data width in bits, 64 or 128
    int unsigned CacheBytes;   // total capacity, 16 KiB to 1 MiB, power of two
    int unsigned NumBanks;     // 1, 2 or 4
    int unsigned NumWays;      // 4, 8 or 16
    int unsigned NumMshr;      // MSHR entries per bank, 2 to 16
    int unsigned NumWb;        // write-back buffer entries per bank, 2 to 8
    int unsigned NumStreams;   // prefetch streams, 1 to 16
    int unsigned PfBudget;     // prefetch line budget, 1 to 64
    int unsigned NumParts;     // partitions, 1 to 8
  } axl_cfg_t;

  // Gateway part: 1 MiB, four banks of 16 ways, four 128-bit ports, two 128-bit manager ports.
  localparam axl_cfg_t CfgGateway = '{
      NumPorts: 4,
      PortDataW: 128,
      NumMemPorts: 2,
      MemDataW: 128,
      CacheBytes: 1024 * 1024,
      NumBanks: 4,
      NumWays: 16,
      NumMshr: 16,
      NumWb: 8,
      NumStreams: 16,
      PfBudget: 64,
      NumParts: 8
  };

  // Controller part: 16 KiB, one bank of four ways, two 64-bit ports, one 64-bit manager port.
  localparam axl_cfg_t CfgController = '{
      NumPorts: 2,
      PortDataW: 64,
      NumMemPorts: 1,
      MemDataW: 64,
      CacheBytes: 16 * 1024,
      NumBanks: 1,
      NumWays: 4,
      NumMshr: 4,
      NumWb: 2,
      NumStreams: 2,
      PfBudget: 8,
      NumParts: 2
  };

  // Third test point: two banks, eight ways, three ports; port and manager widths differ.
  localparam axl_cfg_t CfgSmoke = '{
      NumPorts: 3,
      PortDataW: 64,
      NumMemPorts: 1,
      MemDataW: 128,
      CacheBytes: 64 * 1024,
      NumBanks: 2,
      NumWays: 8,
      NumMshr: 8,
      NumWb: 4,
      NumStreams: 4,
      PfBudget: 16,
      NumParts: 4
  };

  // Builds a configuration from the top-level integer parameters.
  function automatic axl_cfg_t cfg_build(
      int unsigned num_ports, int unsigned port_data_w, int unsigned num_mem_ports,
      int unsigned mem_data_w, int unsigned cache_bytes, int unsigned num_banks,
      int unsigned num_ways, int unsigned num_mshr, int unsigned num_wb, int unsigned num_streams,
      int unsigned pf_budget, int unsigned num_parts);
    axl_cfg_t c;
    c.NumPorts = num_ports;
    c.PortDataW = port_data_w;
    c.NumMemPorts = num_mem_ports;
    c.MemDataW = mem_data_w;
    c.CacheBytes = cache_bytes;
    c.NumBanks = num_banks;
    c.NumWays = num_ways;
    c.NumMshr = num_mshr;
    c.NumWb = num_wb;
    c.NumStreams = num_streams;
    c.PfBudget = pf_budget;
    c.NumParts = num_parts;
    return c;
  endfunction

  // Width of an index into n items, never zero.
  function automatic int unsigned idx_w(int unsigned n);
    return (n > 1) ? unsigned'($clog2(n)) : 1;
  endfunction

  function automatic bit is_pow2(int unsigned n);
    return (n != 0) && ((n & (n - 1)) == 0);
  endfunction

  // Lines held by one bank.
  function automatic int unsigned cfg_bank_lines(axl_cfg_t c);
    return c.CacheBytes / (LineBytes * c.NumBanks);
  endfunction

  // Sets per bank.
  function automatic int unsigned cfg_sets(axl_cfg_t c);
    return c.CacheBytes / (LineBytes * c.NumBanks * c.NumWays);
  endfunction

  // Set index width.
  function automatic int unsigned cfg_set_w(axl_cfg_t c);
    return idx_w(cfg_sets(c));
  endfunction

  // Number of line-address bits that select the bank (0 for one bank).
  function automatic int unsigned cfg_bank_sel_w(axl_cfg_t c);
    return (c.NumBanks > 1) ? unsigned'($clog2(c.NumBanks)) : 0;
  endfunction

  // Way index width.
  function automatic int unsigned cfg_way_w(axl_cfg_t c);
    return idx_w(c.NumWays);
  endfunction

  // Tag width. The tag holds every line-address bit that is not a set-index bit, including the
  // bank-select bits, so that the line address of a victim is rebuilt without inverting the
  // bank hash and the hash may be reprogrammed on an empty cache.
  function automatic int unsigned cfg_tag_w(axl_cfg_t c);
    return LineAddrW - cfg_set_w(c);
  endfunction

  // Subordinate beats per line and manager beats per line.
  function automatic int unsigned cfg_port_beats(axl_cfg_t c);
    return LineBits / c.PortDataW;
  endfunction

  function automatic int unsigned cfg_mem_beats(axl_cfg_t c);
    return LineBits / c.MemDataW;
  endfunction

  // Bypass candidates of a port's reorder buffer: registers that each hold a reserved slot whose
  // response is due, so that its response may pass to R in its own cycle (doc/fe.rst, "Bypass").
  // Two per bank: a port's oldest waiting slots are spread over the banks, whose responses
  // return in any order among banks; with one bank (Controller) two suffice. Gateway 8,
  // Controller 2, smoke point 4.
  function automatic int unsigned cfg_rob_cand(axl_cfg_t c);
    return 2 * c.NumBanks;
  endfunction

  // Write-backs outstanding per bank: acknowledgement records of the write-back buffer, each
  // held from the push to the write's B. A data entry (NumWb of them) is held only until the
  // line is handed to the memory-side manager. With every victim dirty there is one write-back
  // per refill and the write round trip is about the refill's, so a bank needs about as many
  // write-backs in flight as misses: NumMshr, and never fewer than NumWb.
  function automatic int unsigned cfg_wb_out(axl_cfg_t c);
    return (c.NumMshr > c.NumWb) ? c.NumMshr : c.NumWb;
  endfunction

  // Check bits of the SECDED code for `data_w` data bits: the smallest r with
  // 2^r >= data_w + r + 1, plus one overall parity bit. 64 data bits give 8, a (72,64) code.
  function automatic int unsigned secded_ecc_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < (data_w + r + 1)) r++;
    return r + 1;
  endfunction

  // Codeword position of data bit d in the SECDED code: the (d+1)-th position, counted from 1,
  // that is not a power of two. Elaboration-time only (encoder and decoder check matrices).
  function automatic int unsigned secded_data_pos(int unsigned d);
    int unsigned pos;
    int unsigned seen;
    pos  = 2;
    seen = 0;
    while (seen <= d) begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end
    return pos;
  endfunction

  // Legality of a configuration. Units check it at elaboration through AXL_ELAB_CHECK; the
  // top level checks each rule separately so that the message names the parameter.
  function automatic bit cfg_legal(axl_cfg_t c);
    bit ok;
    ok = (c.NumPorts >= 1) && (c.NumPorts <= MaxPorts);
    ok = ok && ((c.PortDataW == 64) || (c.PortDataW == 128));
    ok = ok && ((c.NumMemPorts == 1) || (c.NumMemPorts == 2));
    ok = ok && ((c.MemDataW == 64) || (c.MemDataW == 128));
    ok = ok && is_pow2(c.CacheBytes);
    ok = ok && (c.CacheBytes >= 16 * 1024) && (c.CacheBytes <= 1024 * 1024);
    ok = ok && ((c.NumBanks == 1) || (c.NumBanks == 2) || (c.NumBanks == 4));
    ok = ok && (c.NumMemPorts <= c.NumBanks);
    ok = ok && ((c.NumWays == 4) || (c.NumWays == 8) || (c.NumWays == 16));
    ok = ok && (cfg_sets(c) >= 16) && is_pow2(cfg_sets(c));
    ok = ok && (c.NumMshr >= 2) && (c.NumMshr <= MaxMshr);
    ok = ok && (c.NumWb >= 2) && (c.NumWb <= MaxWb);
    ok = ok && (c.NumStreams >= 1) && (c.NumStreams <= 16);
    ok = ok && (c.PfBudget >= 1) && (c.PfBudget <= 64);
    ok = ok && (c.PfBudget >= c.NumStreams);
    ok = ok && (c.NumParts >= 1) && (c.NumParts <= MaxParts) && (c.NumParts <= c.NumWays);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI encodings
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    AXL_BURST_FIXED = 2'b00,
    AXL_BURST_INCR  = 2'b01,
    AXL_BURST_WRAP  = 2'b10,
    AXL_BURST_RSVD  = 2'b11
  } axl_burst_e;

  typedef enum logic [1:0] {
    AXL_RESP_OKAY   = 2'b00,
    AXL_RESP_EXOKAY = 2'b01,
    AXL_RESP_SLVERR = 2'b10,
    AXL_RESP_DECERR = 2'b11
  } axl_resp_e;

  // AWATOP[5:4]
  typedef enum logic [1:0] {
    AXL_ATOP_NONE  = 2'b00,
    AXL_ATOP_STORE = 2'b01,
    AXL_ATOP_LOAD  = 2'b10,
    AXL_ATOP_SWCMP = 2'b11   // AtomicSwap (AWATOP[0]=0) or AtomicCompare (AWATOP[0]=1)
  } axl_atop_kind_e;

  // Prefetch hint in AxUSER[4:3].
  typedef enum logic [1:0] {
    AXL_PF_NORMAL     = 2'b00,  // train the stream detector, prefetch at the adaptive depth
    AXL_PF_NONE       = 2'b01,  // neither train nor prefetch for this access
    AXL_PF_AGGRESSIVE = 2'b10,  // start a new stream at the maximum depth
    AXL_PF_RSVD       = 2'b11   // treated as AXL_PF_NORMAL
  } axl_pf_hint_e;

  // Fields of the address and read-address channels (identical content).
  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [AddrW-1:0] addr;
    logic [7:0]       len;
    logic [2:0]       size;
    axl_burst_e       burst;
    logic             lock;
    logic [3:0]       cache;
    logic [2:0]       prot;
    logic [QosW-1:0]  qos;
    logic [UserW-1:0] user;
    logic [AtopW-1:0] atop;   // AW only; zero on AR
  } axl_ax_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    axl_resp_e      resp;
  } axl_b_t;

  // Read response fields other than data.
  typedef struct packed {
    logic [IdW-1:0] id;
    axl_resp_e      resp;
    logic           last;
  } axl_r_meta_t;

  // ---------------------------------------------------------------------------------------------
  // Requests into a bank (front end, prefetcher, maintenance engine -> crossbar -> bank)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    AXL_OP_READ        = 4'h0,  // demand read of one line; response carries the line
    AXL_OP_WRITE       = 4'h1,  // write of bytes of one line under wstrb; response is an ack
    AXL_OP_ATOMIC      = 4'h2,  // AMBA 5 atomic on up to 8 bytes (see amo_*), returns old line
    AXL_OP_PREFETCH    = 4'h3,  // fill the line if absent; no response to a requester
    AXL_OP_CLEAN       = 4'h4,  // write back the line if dirty, keep it valid
    AXL_OP_INVAL       = 4'h5,  // drop the line without write-back
    AXL_OP_CLEAN_INVAL = 4'h6,  // write back if dirty, then drop
    AXL_OP_SPM_READ    = 4'h7,  // scratchpad read of the line at (set, way)
    AXL_OP_SPM_WRITE   = 4'h8,  // scratchpad write of the line at (set, way)
    AXL_OP_SYNC        = 4'h9   // barrier: answered once every write-back the bank accepted
                                // before it has been acknowledged by memory
  } axl_op_e;

  // Atomic operation, decoded from AWATOP by the front end.
  typedef enum logic [3:0] {
    AXL_AMO_ADD  = 4'h0,
    AXL_AMO_CLR  = 4'h1,
    AXL_AMO_EOR  = 4'h2,
    AXL_AMO_SET  = 4'h3,
    AXL_AMO_SMAX = 4'h4,
    AXL_AMO_SMIN = 4'h5,
    AXL_AMO_UMAX = 4'h6,
    AXL_AMO_UMIN = 4'h7,
    AXL_AMO_SWAP = 4'h8,
    AXL_AMO_CMP  = 4'h9
  } axl_amo_op_e;

  // Requester of a bank request; selects the response destination.
  typedef enum logic [2:0] {
    AXL_SRC_PORT0 = 3'd0,
    AXL_SRC_PORT1 = 3'd1,
    AXL_SRC_PORT2 = 3'd2,
    AXL_SRC_PORT3 = 3'd3,
    AXL_SRC_PF    = 3'd4,  // stream prefetcher
    AXL_SRC_MAINT = 3'd5   // maintenance engine
  } axl_src_e;

  localparam int unsigned NumAuxSrc = 2;  // prefetcher and maintenance engine

  typedef struct packed {
    axl_op_e                 op;
    logic [AddrW-1:0]        addr;         // byte address; set/way ops: set index in its place
    axl_src_e                src;          // requester
    logic [ReqTagW-1:0]      tag;          // requester's tag, returned unchanged in the response
    logic [PartW-1:0]        part;         // partition ID from AxUSER
    axl_pf_hint_e            pf_hint;      // prefetch hint from AxUSER
    logic [QosW-1:0]         qos;          // AxQOS
    logic                    alloc;        // allocate on a miss (AxCACHE allocate hint)
    logic                    setway;       // maintenance by set and way (bank in `bank`)
    logic                    part_match;   // set/way maintenance only if the line's partition
                                           // equals `part` (maintenance by partition)
    logic                    range_match;  // set/way maintenance only if the line's address
                                           // lies in the maintenance range held by the bank
                                           // (axl_mnt_range_t, filtered range walk)
    logic                    bank_valid;   // route to `bank` instead of hashing the address
    logic [BankW-1:0]        bank;         // explicit bank for set/way and scratchpad requests
    logic [WayW-1:0]         way;          // way for set/way and scratchpad requests
    logic [LineBits-1:0]     wdata;        // write data or atomic operand, at its byte lanes
    logic [LineBytes-1:0]    wstrb;        // byte strobes within the line
    axl_amo_op_e             amo_op;       // atomic operation (op == AXL_OP_ATOMIC)
    logic [1:0]              amo_size;     // log2 of the atomic operand size in bytes (1 to 8)
    logic                    amo_ret;      // atomic returns the old value (Load, Swap, Compare)
    logic [63:0]             amo_cmp;      // AtomicCompare compare value, at the operand's lanes
                                           // of its 64-bit word
    logic                    amo_be;       // atomic operands and result are big-endian
    logic                    excl;         // exclusive access: READ sets, WRITE checks the bank's
                                           // reservation of (src, excl_slot) (architecture,
                                           // "Exclusive accesses")
    logic [ExclSlotW-1:0]    excl_slot;    // reservation slot of the requesting port
    logic [2:0]              prot;         // AxPROT, carried to the refill of a miss
    logic [WordsPerLine-1:0] need_words;   // READ: 64-bit words of the line that the requester's
                                           // burst reads (front end); zero counts as all ones
                                           // (prefetcher, maintenance engine); a read miss is
                                           // answered once these words have arrived
  } axl_req_t;

  // Command of a line request: axl_req_t without its write data, strobes and compare value,
  // in the record's order, plus two fields that the bank fills in at acceptance (zero in the
  // requesters and the crossbar). Declared once: the front end, the crossbar and the bank store
  // and carry requests in this form, and the data part (axl_req_data_t) only for WRITE, ATOMIC
  // and SPM_WRITE (architecture, "Record widths and where they are stored").
  localparam int unsigned ReqWdIdxW = 4;  // write data store entry width in the command

  typedef struct packed {
    axl_op_e                 op;
    logic [AddrW-1:0]        addr;
    axl_src_e                src;
    logic [ReqTagW-1:0]      tag;
    logic [PartW-1:0]        part;
    axl_pf_hint_e            pf_hint;
    logic [QosW-1:0]         qos;
    logic                    alloc;
    logic                    setway;
    logic                    part_match;
    logic                    range_match;
    logic                    bank_valid;
    logic [BankW-1:0]        bank;
    logic [WayW-1:0]         way;
    axl_amo_op_e             amo_op;
    logic [1:0]              amo_size;
    logic                    amo_ret;
    logic                    amo_be;
    logic                    excl;
    logic [ExclSlotW-1:0]    excl_slot;
    logic [2:0]              prot;
    logic [WordsPerLine-1:0] need_words;
    logic [ReqWdIdxW-1:0]    wd;           // bank: entry of the write data store holding the data
    logic                    full_line;    // bank: every byte strobe of the line is set
  } axl_req_cmd_t;

  // Data part of a line request (WRITE, ATOMIC, SPM_WRITE; zero for every other operation).
  typedef struct packed {
    logic [LineBits-1:0]  wdata;
    logic [LineBytes-1:0] wstrb;
    logic [63:0]          amo_cmp;
  } axl_req_data_t;

  // Bits of the command that axl_req_t does not carry (filled in by the bank).
  localparam int unsigned ReqCmdLocalW = ReqWdIdxW + 1;

  // The command and the data part of a request, and the request from the two (wd and full_line
  // are not part of axl_req_t). Each split function reads only its part of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic axl_req_cmd_t req_cmd(axl_req_t r);
    axl_req_cmd_t c;
    c             = '0;
    c.op          = r.op;
    c.addr        = r.addr;
    c.src         = r.src;
    c.tag         = r.tag;
    c.part        = r.part;
    c.pf_hint     = r.pf_hint;
    c.qos         = r.qos;
    c.alloc       = r.alloc;
    c.setway      = r.setway;
    c.part_match  = r.part_match;
    c.range_match = r.range_match;
    c.bank_valid  = r.bank_valid;
    c.bank        = r.bank;
    c.way         = r.way;
    c.amo_op      = r.amo_op;
    c.amo_size    = r.amo_size;
    c.amo_ret     = r.amo_ret;
    c.amo_be      = r.amo_be;
    c.excl        = r.excl;
    c.excl_slot   = r.excl_slot;
    c.prot        = r.prot;
    c.need_words  = r.need_words;
    return c;
  endfunction

  function automatic axl_req_data_t req_data(axl_req_t r);
    axl_req_data_t d;
    d.wdata   = r.wdata;
    d.wstrb   = r.wstrb;
    d.amo_cmp = r.amo_cmp;
    return d;
  endfunction

  function automatic axl_req_t req_join(axl_req_cmd_t c, axl_req_data_t d);
    axl_req_t r;
    r.op          = c.op;
    r.addr        = c.addr;
    r.src         = c.src;
    r.tag         = c.tag;
    r.part        = c.part;
    r.pf_hint     = c.pf_hint;
    r.qos         = c.qos;
    r.alloc       = c.alloc;
    r.setway      = c.setway;
    r.part_match  = c.part_match;
    r.range_match = c.range_match;
    r.bank_valid  = c.bank_valid;
    r.bank        = c.bank;
    r.way         = c.way;
    r.wdata       = d.wdata;
    r.wstrb       = d.wstrb;
    r.amo_op      = c.amo_op;
    r.amo_size    = c.amo_size;
    r.amo_ret     = c.amo_ret;
    r.amo_cmp     = d.amo_cmp;
    r.amo_be      = c.amo_be;
    r.excl        = c.excl;
    r.excl_slot   = c.excl_slot;
    r.prot        = c.prot;
    r.need_words  = c.need_words;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operations whose request carries the data part.
  function automatic logic op_has_data(axl_op_e op);
    return (op == AXL_OP_WRITE) || (op == AXL_OP_ATOMIC) || (op == AXL_OP_SPM_WRITE);
  endfunction

  // Response from a bank to the requester named in `src`.
  typedef struct packed {
    axl_src_e                src;
    logic [ReqTagW-1:0]      tag;
    axl_op_e                 op;       // op of the request being answered
    axl_resp_e               resp;     // OKAY, SLVERR (uncorrectable data, downstream error),
                                       // DECERR (downstream decode error, scratchpad range)
    logic [LineBits-1:0]     rdata;    // the line (reads, atomics returning old data)
    logic [WordsPerLine-1:0] poison;   // rdata word w is uncorrectable (READ, SPM_READ, ATOMIC)
    logic                    exokay;   // exclusive READ: reservation set; exclusive WRITE: passed
                                       // and performed (clear: failed, nothing written)
    logic                    pf_drop;  // PREFETCH: dropped without a fill; may be issued again
  } axl_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Bank <-> memory-side manager
  // ---------------------------------------------------------------------------------------------
  // Refill read of one line. The manager issues a WRAP burst starting at `addr`'s beat.
  typedef struct packed {
    logic [AddrW-1:0]    addr;  // line address with the critical byte offset
    logic [BankW-1:0]    bank;
    logic [MshrIdxW-1:0] mshr;
    logic [QosW-1:0]     qos;   // AxQOS of the request that allocated the MSHR
    logic [2:0]          prot;  // AxPROT of that request
  } axl_refill_req_t;

  // One refill beat, forwarded by the manager from its R register to the bank of the MSHR in the
  // next cycle. Valid only, no ready: a bank takes every beat, at most one per cycle. A refill's
  // beats arrive in WRAP order from the critical beat, `last` on the final one. With a 64-bit
  // manager port `data[127:64]` and `poison[1]` are zero.
  typedef struct packed {
    logic [MshrIdxW-1:0]       mshr;    // MSHR entry (RID bits 3:0)
    logic [MemBeatW-1:0]       beat;    // position in the line, in MemDataW beats
    logic [MaxMemDataW-1:0]    data;    // beat data (line bits beat * MemDataW upward)
    logic [MaxMemDataW/64-1:0] poison;  // RUSER: 64-bit word i of the beat arrived poisoned
    axl_resp_e                 resp;    // RRESP of this beat merged with the earlier beats of
                                        // the refill (DECERR over SLVERR over OKAY)
    logic                      last;    // RLAST: the refill is complete
  } axl_fill_beat_t;

  // Write-back of one line (dirty victim, clean by maintenance, or a write not allocated).
  typedef struct packed {
    logic [LineAddrW-1:0]    line;
    logic [BankW-1:0]        bank;
    logic [WbIdxW-1:0]       wb;      // acknowledgement record, below cfg_wb_out
    logic [LineBits-1:0]     data;
    logic [LineBytes-1:0]    strb;    // all ones for a victim line
    logic [WordsPerLine-1:0] poison;  // word w is uncorrectable: sent poisoned (manager WUSER)
  } axl_wb_req_t;

  typedef struct packed {
    logic [WbIdxW-1:0] wb;    // acknowledgement record of the write-back
    axl_resp_e         resp;
  } axl_wb_ack_t;

  // ---------------------------------------------------------------------------------------------
  // Prefetcher events from the banks
  // ---------------------------------------------------------------------------------------------
  // Prefetch completion is not an event: the bank answers every AXL_OP_PREFETCH request with a
  // response to AXL_SRC_PF once the line is resident, already present, or dropped.
  typedef enum logic [1:0] {
    AXL_PFE_DEMAND_MISS  = 2'd0,  // demand read or write missed and allocated an MSHR
    AXL_PFE_INFLIGHT_HIT = 2'd1,  // demand access merged into an MSHR opened by a prefetch
    AXL_PFE_PF_HIT       = 2'd2,  // first demand hit on a resident line filled by a prefetch
    AXL_PFE_RSVD         = 2'd3   // not used
  } axl_pf_event_e;

  typedef struct packed {
    axl_pf_event_e        kind;
    logic [LineAddrW-1:0] line;
    logic [PartW-1:0]     part;
    axl_pf_hint_e         pf_hint;
  } axl_pf_event_t;

  // ---------------------------------------------------------------------------------------------
  // Errors and configuration registers
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    AXL_ERR_TAG_CORR    = 3'd0,  // single-bit tag error, corrected in place
    AXL_ERR_TAG_UNCORR  = 3'd1,  // not produced: an uncorrectable tag is AXL_ERR_TAG_LOST
    AXL_ERR_DATA_CORR   = 3'd2,  // single-bit data error, corrected in place
    AXL_ERR_DATA_UNCORR = 3'd3,  // uncorrectable or poisoned data word read; the word is poisoned
    AXL_ERR_WB_UNCORR   = 3'd4,  // dirty victim or cleaned line written back with poisoned words
    AXL_ERR_MEM_WRITE   = 3'd5,  // downstream write-back answered SLVERR or DECERR
    AXL_ERR_MEM_READ    = 3'd6,  // refill with poisoned words; refill SLVERR/DECERR is not recorded
    AXL_ERR_TAG_LOST    = 3'd7   // uncorrectable tag of a way that may have held dirty data
  } axl_err_kind_e;

  // Where an error was found (error record source, in the style of a RAS error record).
  typedef enum logic [2:0] {
    AXL_ESRC_ACCESS = 3'd0,  // a request's lookup or data access
    AXL_ESRC_SCRUB  = 3'd1,  // a patrol scrub step
    AXL_ESRC_FILL   = 3'd2,  // a refill from memory
    AXL_ESRC_EVICT  = 3'd3,  // a victim or cleaned line on its way to memory
    AXL_ESRC_MEM    = 3'd4   // a downstream response
  } axl_err_src_e;

  // One error record from a bank (ECC) to the register block's error log.
  typedef struct packed {
    axl_err_kind_e        kind;
    axl_err_src_e         src;       // where it was found
    logic [BankW-1:0]     bank;
    logic [LineAddrW-1:0] line;      // line address when known, else {set} in the low bits
    logic [WayW-1:0]      way;
    logic [2:0]           word;      // 64-bit word of the line (data errors)
    logic [7:0]           syndrome;
    logic                 ovf;       // records of this bank were lost before this one
  } axl_err_rec_t;

  // Error injection command, register block -> banks (core clock domain). `valid` is a one-cycle
  // strobe that arms the injection in bank `bank`; the bank flips the codeword bits on the next
  // write of its data (tag) array, or with `at_setway` on the next write of (set, way), and
  // answers with a one-cycle inj_done strobe.
  typedef struct packed {
    logic             valid;      // arm (strobe)
    logic             tag;        // 1: tag array, 0: data array
    logic             dbl;        // 1: flip bits `bitpos` and `bitpos + 1` (uncorrectable)
    logic [BankW-1:0] bank;       // bank to arm
    logic             at_setway;  // 1: only a write of (set, way); 0: the next write
    logic [15:0]      set;
    logic [WayW-1:0]  way;
    logic [2:0]       word;       // data: 64-bit word whose codeword is changed
    logic [6:0]       bitpos;     // first codeword bit flipped (0 to 71 data, 0 to tag width)
  } axl_inj_t;

  // Performance-monitor events of one bank in one cycle (one-cycle strobes). The request events
  // (rd_*, wr_*, amo, park, pf_useful, pf_late) describe the operation named by ev_src and
  // ev_part; occupancy changes name their own partition.
  typedef struct packed {
    logic             rd_hit;        // demand read hit (resident line)
    logic             rd_miss;       // demand read miss (MSHR allocated or merged)
    logic             wr_hit;        // write hit
    logic             wr_miss;       // write miss (allocated, merged or written around)
    logic             amo;           // atomic performed
    logic             park;          // request parked (waits for an event)
    logic             replay;        // request replayed (set hazard or woken from parking)
    logic             evict;         // valid line evicted
    logic             wb;            // write-back handed to the memory side
    logic             mshr_full;     // every MSHR busy this cycle
    logic             pf_useful;     // first demand hit on a line filled by a prefetch
    logic             pf_late;       // demand access merged into an MSHR opened by a prefetch
    logic             ecc_corr;      // corrected error
    logic             ecc_uncorr;    // uncorrectable error
    axl_src_e         ev_src;        // requester of the request event
    logic [PartW-1:0] ev_part;       // partition of the request event
    logic             occ_inc;       // a line of partition occ_inc_part was installed
    logic [PartW-1:0] occ_inc_part;
    logic             occ_dec;       // a line of partition occ_dec_part left the cache
    logic [PartW-1:0] occ_dec_part;
  } axl_pmu_evt_t;

  // Per-port AxUSER default (register PORT_USERn): with en set, {hint, part} replaces the port's
  // AxUSER on every AR and AW.
  typedef struct packed {
    logic             en;    // replace AxUSER
    axl_pf_hint_e     hint;  // prefetch hint
    logic [PartW-1:0] part;  // partition ID
  } axl_port_user_t;

  // Register values driven from the register block into the core clock domain.
  typedef struct packed {
    logic [1:0][31:0]                 hash_mask;        // bank-select bit i ^= ^(line[b+31:b] & m)
    logic [MaxParts-1:0][MaxWays-1:0] part_ways;        // ways each partition may allocate into
    logic [MaxWays-1:0]               spm_ways;         // ways given to the scratchpad
    logic [AddrW-1:0]                 spm_base;         // scratchpad window base address
    logic                             pf_enable;        // stream prefetcher on
    logic                             scrub_enable;     // patrol scrubber on
    logic [15:0]                      scrub_interval;   // cycles between scrub steps
    logic [MaxPorts-1:0][3:0]         port_weight;      // crossbar credits per port per round
    logic [MaxParts-1:0]              pf_part_enable;   // partitions whose accesses train and
                                                        // prefetch
    logic [6:0]                       pf_max_depth;     // largest stream depth, lines
    logic [6:0]                       pf_budget;        // prefetch line budget in use
    logic [4:0]                       pf_streams;       // streams in use, 1 to NumStreams
    logic [4:0]                       pf_mshr_reserve;  // MSHRs per bank a prefetch leaves free
    logic [QosW-1:0]                  wb_qos;           // AWQOS of write-backs
    logic [2:0]                       wb_prot;          // AWPROT of write-backs
    axl_port_user_t [MaxPorts-1:0]    port_user;        // per-port AxUSER default
  } axl_csr_t;


  // ---------------------------------------------------------------------------------------------
  // Maintenance commands (register block -> maintenance engine)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    AXL_MNT_CLEAN       = 2'd0,  // write back dirty lines, keep them valid
    AXL_MNT_INVAL       = 2'd1,  // drop lines without write-back
    AXL_MNT_CLEAN_INVAL = 2'd2,  // write back dirty lines, then drop them
    AXL_MNT_RSVD        = 2'd3   // rejected by the register block
  } axl_mnt_op_e;

  typedef enum logic [2:0] {
    AXL_MNT_BY_RANGE  = 3'd0,  // every line in [addr_lo, addr_hi], line granular
    AXL_MNT_BY_SETWAY = 3'd1,  // one line at (bank, set, way)
    AXL_MNT_BY_PART   = 3'd2,  // every line allocated by partition `part`
    AXL_MNT_ALL       = 3'd3,  // the whole cache
    AXL_MNT_BY_WAYS   = 3'd4,  // every set of every bank, the ways in `way_mask`
    AXL_MNT_SYNC      = 3'd5   // barrier: every write-back accepted before it is in memory
  } axl_mnt_scope_e;

  typedef struct packed {
    axl_mnt_op_e          op;
    axl_mnt_scope_e       scope;
    logic [LineAddrW-1:0] line_lo;   // range start (BY_RANGE)
    logic [LineAddrW-1:0] line_hi;   // range end, inclusive (BY_RANGE)
    logic [BankW-1:0]     bank;      // BY_SETWAY
    logic [15:0]          set;       // BY_SETWAY
    logic [WayW-1:0]      way;       // BY_SETWAY
    logic [PartW-1:0]     part;      // BY_PART
    logic [MaxWays-1:0]   way_mask;  // BY_WAYS
  } axl_mnt_cmd_t;

  // Range of a filtered range walk (maintenance engine -> every bank, from flops). A range
  // command of more lines than the cache walks every (bank, set, way) with req.range_match set;
  // the bank acts only on a valid line whose address lies in [line_lo, line_hi]. The engine
  // changes it only when no request with range_match is outstanding.
  typedef struct packed {
    logic [LineAddrW-1:0] line_lo;  // first line of the range
    logic [LineAddrW-1:0] line_hi;  // last line of the range, inclusive
  } axl_mnt_range_t;

  // Completion of one maintenance command (maintenance engine -> register block).
  typedef struct packed {
    axl_resp_e resp;  // OKAY, or the first error seen (a write-back answered
                      // SLVERR or DECERR)
  } axl_mnt_status_t;

  // Number of bits in the hash masks.
  localparam int unsigned HashMaskW = 32;

  // Bank of a cacheable line under the programmable XOR hash (architecture, "Bank hash"):
  // bank[i] = line[i] ^ ^(line[sel_w+31:sel_w] & mask[i]) for i < sel_w, the bank-select width
  // (cfg_bank_sel_w), and zero above. One 32-bit AND and a five-level XOR tree per bank bit. The
  // front ends, the crossbar and the prefetcher all call this function.
  function automatic logic [BankW-1:0] bank_hash(
      logic [LineAddrW-1:0] line, logic [1:0][HashMaskW-1:0] mask, int unsigned sel_w);
    logic [BankW-1:0] bank;
    bank = '0;
    for (int unsigned i = 0; i < BankW; i++) begin
      if (i < sel_w) bank[i] = line[i] ^ (^(line[sel_w+:HashMaskW] & mask[i]));
    end
    return bank;
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Simulation only: initial content of the RAM models
  // ---------------------------------------------------------------------------------------------
  // A RAM model fills its array with pseudo-random words from its own xorshift64 generator,
  // started from a hash of its instance path and the +seed=N plusarg of the run, and never from
  // the simulator's random stream: adding, removing or resizing a RAM then leaves the stimulus
  // of every test unchanged, and the content still differs between instances and seeds.
  function automatic longint unsigned sim_ram_seed(string path);
    longint unsigned h;
    int unsigned seed;
    h = 64'hcbf29ce484222325;  // FNV-1a offset basis
    for (int i = 0; i < path.len(); i++) begin
      h = (h ^ 64'(unsigned'(path[i]))) * 64'h100000001b3;
    end
    if ($value$plusargs("seed=%d", seed) != 0) begin
      h = h ^ {32'h9e3779b9, seed};
    end
    return (h == 0) ? 64'h1 : h;
  endfunction

  // Next state of a xorshift64 generator (never zero from a non-zero state).
  function automatic longint unsigned sim_ram_next(longint unsigned x);
    longint unsigned y;
    y = x ^ (x << 13);
    y = y ^ (y >> 7);
    return y ^ (y << 17);
  endfunction

  // Widest word that sim_ram_word fills; bits of a wider word above it start at zero.
  localparam int unsigned SimRamMaxW = 4096;

  // Initial content of the next word of a RAM model of `width` bits (the low `width` bits of
  // the result): the generator `rng` advanced once per 64 bits, the latest draw in the low bits;
  // zero with `zero` (+axl_ram_zero). Every RAM model fills its array through this function.
  function automatic logic [SimRamMaxW-1:0] sim_ram_word(inout longint unsigned rng,
                                                         input int unsigned width, input bit zero);
    logic [SimRamMaxW-1:0] word;
    word = '0;
    if (!zero) begin
      for (int unsigned j = 0; j < (width + 63) / 64; j++) begin
        rng  = sim_ram_next(rng);
        word = {word[SimRamMaxW-65:0], rng};
      end
    end
    return word;
  endfunction
`endif

endpackage
