// Port front end private definitions: reorder-slot and exclusive-monitor records, the requester
// tag encoding, and the AXI burst arithmetic shared by the read and write paths.
//
// Every function here is combinational and works on the low 12 address bits (the 4 KiB page),
// since no legal burst crosses a page and the upper address bits are constant over a burst.
// doc/fe.rst describes how the read and write paths use them.
package axl_fe_pkg;

  // ---------------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RobSlots = axl_pkg::PortRdOutstanding;  // reorder buffer slots
  localparam int unsigned RobSlotW = $clog2(RobSlots);
  localparam int unsigned WrEntries = axl_pkg::PortWrOutstanding;  // write bursts tracked
  localparam int unsigned WrEntryW = $clog2(WrEntries);
  localparam int unsigned BeatCntW = 9;  // beats of one burst, 1 to 256
  localparam int unsigned PageW = 12;  // byte offset within a 4 KiB page
  localparam int unsigned PageBytes = 4096;
  localparam logic [PageW-1:0] PageOne = PageW'(1'b1);
  localparam int unsigned LineCntW = 7;  // line requests of one burst in flight, 0 to 64
  localparam int unsigned ExclLenW = 4;  // exclusive bursts have at most 16 beats
  localparam int unsigned ExclMaxLog = 7;  // exclusive bursts move at most 128 bytes

  // Requester tag: the top bit selects the kind, the low bits the slot or entry.
  localparam int unsigned TagKindBit = axl_pkg::ReqTagW - 1;
  localparam logic TagKindRob = 1'b0;  // tag[RobSlotW-1:0] is a reorder slot
  localparam logic TagKindWr = 1'b1;  // tag[WrEntryW-1:0] is a write entry

  // ---------------------------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------------------------
  // Reorder slot: one line request of a read burst, an atomic returning data, or a burst that
  // ends in an error without a request (no_data).
  typedef struct packed {
    logic [axl_pkg::IdW-1:0]  id;         // AXI ID of the R beats
    logic [axl_pkg::OffW-1:0] offset;     // byte offset in the line of the first beat
    logic [BeatCntW-1:0]      beats;      // R beats of this slot
    logic [2:0]               size;       // AxSIZE
    logic [axl_pkg::OffW-1:0] wrap_mask;  // offset bits that advance (WRAP inside one line)
    logic                     last;       // the slot's last beat is the burst's last beat
    logic                     no_data;    // no line request: beats carry err_resp and zero data
    axl_pkg::axl_resp_e       err_resp;   // response of a no_data slot
    logic                     excl;       // exclusive read: OKAY becomes EXOKAY
    logic                     atomic;     // atomic: the response also acknowledges wr_entry
    logic [WrEntryW-1:0]      wr_entry;   // write entry of the atomic
    logic                     rd;         // a read burst's slot (counts toward acceptance)
    logic                     ctx;        // split context that allocated it
  } rob_meta_t;

  // The AR fields that the read path uses, as held in the AR queue and the split contexts
  // (AxCACHE does not change a read, and an AR has no AWATOP).
  typedef struct packed {
    logic [axl_pkg::IdW-1:0]   id;
    logic [axl_pkg::AddrW-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    axl_pkg::axl_burst_e       burst;
    logic                      lock;
    logic [2:0]                prot;
    logic [axl_pkg::QosW-1:0]  qos;
    logic [axl_pkg::UserW-1:0] user;
  } ar_rec_t;

  // Attributes of the write assembler's current burst, registered when the burst loads.
  typedef struct packed {
    logic                          spm;        // in the scratchpad window
    logic                          ret;        // atomic with an R response (holds a slot)
    logic [RobSlotW-1:0]           slot;       // its reorder slot
    logic [WrEntryW-1:0]           entry;      // write entry
    logic [axl_pkg::AddrW-1:PageW] addr_hi;    // address above the page offset
    logic [2:0]                    size;       // AWSIZE
    logic [PageW-1:0]              adv;        // address bits that advance (WRAP container)
    logic                          wrap_line;  // WRAP inside one line: one segment
    logic [axl_pkg::PartW-1:0]     part;
    axl_pkg::axl_pf_hint_e         hint;
    logic [axl_pkg::QosW-1:0]      qos;
    logic                          alloc;      // allocate on a miss
    axl_pkg::axl_amo_op_e          amo_op;
    logic [1:0]                    amo_size;
    logic                          excl;       // exclusive write sent with excl_slot
    logic [axl_pkg::ExclSlotW-1:0] excl_slot;
    logic [2:0]                    prot;
    logic [axl_pkg::OffW-1:0]      amo_off;    // AWADDR within the line (atomic)
    logic                          cmp2;       // two-beat AtomicCompare
    logic                          be;         // big-endian atomic
  } wr_burst_t;

  // How the write assembler treats a burst.
  typedef enum logic [1:0] {
    WrModeDrop = 2'd0,  // consume the data, issue nothing
    WrModeLine = 2'd1,  // write (or scratchpad write) line requests
    WrModeAmo  = 2'd2   // one atomic request
  } wr_mode_e;

  // Decode of the AW queue head (axl_fe_aw_dec): checks, atomic fields, mode and response.
  typedef struct packed {
    logic                 is_atomic;  // AWATOP names an atomic
    axl_pkg::axl_amo_op_e amo_op;     // its ALU operation
    logic                 amo_cmp2;   // 16-byte AtomicCompare in two beats of a 64-bit port
    logic                 amo_be;     // big-endian AtomicStore or AtomicLoad
    logic [2:0]           opnd_log;   // log2 of the atomic operand bytes
    logic                 amo_err;    // the atomic fails its checks
    logic                 needs_rob;  // atomic with an R response: needs a reorder slot
    logic [BeatCntW-1:0]  ret_beats;  // R beats of a failed atomic
    logic                 in_window;  // in the scratchpad window
    logic                 excl_try;   // legal one-line exclusive write
    wr_mode_e             mode;       // how the burst is treated
    axl_pkg::axl_resp_e   resp;       // B response decided at the head
  } aw_dec_t;

  // Exclusive access attributes: a reservation, or the attributes of an exclusive write.
  typedef struct packed {
    logic [axl_pkg::IdW-1:0]   id;
    logic [axl_pkg::AddrW-1:0] addr;
    logic [2:0]                size;
    logic [ExclLenW-1:0]       len;
  } excl_rec_t;

  // Beat generator load of a reorder slot: what the reorder buffer's R generation needs to send
  // a slot's beats from a given beat on. The select register holds one for the picked slot; the
  // bypass gives one for the beats after its second.
  typedef struct packed {
    logic [RobSlotW-1:0]              slot;    // the slot, released after its last beat
    logic [axl_pkg::OffW-1:0]         addr;    // byte offset in the line of the next beat
    logic [BeatCntW-1:0]              left;    // beats left in the slot
    logic [2:0]                       size;    // AxSIZE
    logic [axl_pkg::OffW-1:0]         wmask;   // offset bits that advance (rob_meta_t)
    logic [axl_pkg::IdW-1:0]          id;      // RID
    axl_pkg::axl_resp_e               resp;    // the slot's response before poison
    logic [axl_pkg::WordsPerLine-1:0] poison;  // poisoned 64-bit words of the line
    logic                             last;    // the slot's last beat is the burst's last
    logic                             nodata;  // no line stored: zero data
    logic                             rd;      // a read burst's slot
    logic                             ctx;     // its split context
  } rob_gen_t;

  // ---------------------------------------------------------------------------------------------
  // Burst arithmetic
  // ---------------------------------------------------------------------------------------------

  // Ones in the low `size` bits: the byte offset within one transfer.
  function automatic logic [PageW-1:0] size_mask(logic [2:0] size);
    return ~({PageW{1'b1}} << size);
  endfunction

  // Byte mask of a WRAP container, ((len + 1) << size) - 1; len is 1, 3, 7 or 15.
  function automatic logic [PageW-1:0] wrap_mask(logic [3:0] len, logic [2:0] size);
    return (PageW'(len) << size) | size_mask(size);
  endfunction

  // Address of the next beat: the aligned address plus the transfer size, with the bits above
  // `adv_mask` held (the WRAP container; all ones for INCR, which cannot cross the page).
  function automatic logic [PageW-1:0] next_beat(logic [PageW-1:0] addr, logic [2:0] size,
                                                 logic [PageW-1:0] adv_mask);
    logic [PageW-1:0] inc;
    inc = (addr & ~size_mask(size)) + (PageOne << size);
    return (addr & ~adv_mask) | (inc & adv_mask);
  endfunction

  // The two checks and the record conversion below read only some fields of the address record.
  /* verilator lint_off UNUSEDSIGNAL */

  // AR record of an AR payload, and the AR payload of a record (AxCACHE and AWATOP zero).
  function automatic ar_rec_t ar_rec(axl_pkg::axl_ax_t ax);
    return
    '{
        id: ax.id,
        addr: ax.addr,
        len: ax.len,
        size: ax.size,
        burst: ax.burst,
        lock: ax.lock,
        prot: ax.prot,
        qos: ax.qos,
        user: ax.user
    }
    ;
  endfunction

  function automatic axl_pkg::axl_ax_t ar_ax(ar_rec_t rec);
    axl_pkg::axl_ax_t ax;
    ax       = '0;
    ax.id    = rec.id;
    ax.addr  = rec.addr;
    ax.len   = rec.len;
    ax.size  = rec.size;
    ax.burst = rec.burst;
    ax.lock  = rec.lock;
    ax.prot  = rec.prot;
    ax.qos   = rec.qos;
    ax.user  = rec.user;
    return ax;
  endfunction

  // SLVERR conditions of the AXI checks: FIXED or reserved burst, a WRAP with a length other
  // than 2, 4, 8 or 16 or an unaligned address, AxSIZE wider than the port, and an INCR burst
  // crossing a 4 KiB boundary. The page check adds the aligned start and the burst length in
  // bytes: a 17-bit add.
  function automatic logic burst_illegal(axl_pkg::axl_ax_t ax, logic [2:0] beat_log);
    logic [PageW-1:0] start;
    logic [     16:0] end_off;
    logic             bad;
    bad = 1'b0;
    start = ax.addr[PageW-1:0] & ~size_mask(ax.size);
    end_off = 17'(start) + (17'({1'b0, ax.len} + 9'd1) << ax.size);
    if ((ax.burst == axl_pkg::AXL_BURST_FIXED) || (ax.burst == axl_pkg::AXL_BURST_RSVD)) begin
      bad = 1'b1;
    end
    if (ax.size > beat_log) begin
      bad = 1'b1;
    end
    if (ax.burst == axl_pkg::AXL_BURST_WRAP) begin
      if (!((ax.len == 8'd1) || (ax.len == 8'd3) || (ax.len == 8'd7) || (ax.len == 8'd15))) begin
        bad = 1'b1;
      end
      if ((ax.addr[PageW-1:0] & size_mask(ax.size)) != '0) begin
        bad = 1'b1;
      end
    end
    if ((ax.burst == axl_pkg::AXL_BURST_INCR) && (end_off > 17'(PageBytes))) begin
      bad = 1'b1;
    end
    return bad;
  endfunction

  // AXI exclusive access rules: 1, 2, 4, 8 or 16 beats, at most 128 bytes in all, the address
  // aligned to the total byte count. The beat count is a power of two, so log2(len + 1) is the
  // number of ones in len.
  function automatic logic excl_legal(axl_pkg::axl_ax_t ax);
    logic [3:0] len_log;
    logic [3:0] total_log;
    logic [7:0] total_mask;
    len_log = 4'(ax.len[0]) + 4'(ax.len[1]) + 4'(ax.len[2]) + 4'(ax.len[3]);
    total_log = 4'(ax.size) + len_log;
    total_mask = ~(8'hff << total_log);
    return (ax.len[7:4] == '0) && ((ax.len[3:0] & (ax.len[3:0] + 4'd1)) == '0) &&
        (total_log <= 4'(ExclMaxLog)) && ((ax.addr[7:0] & total_mask) == '0);
  endfunction

  // An exclusive access that the reservation granule (one line) holds: at most 64 bytes. With
  // excl_legal (aligned to its total size) its bytes then lie in one line.
  function automatic logic excl_one_line(axl_pkg::axl_ax_t ax);
    logic [3:0] len_log;
    len_log = 4'(ax.len[0]) + 4'(ax.len[1]) + 4'(ax.len[2]) + 4'(ax.len[3]);
    return (4'(ax.size) + len_log) <= 4'(axl_pkg::OffW);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Byte lanes of one beat of a port of 2^beat_log bytes that carry data for an access of
  // 2^size bytes at `addr`: from the address to the end of its aligned transfer. Returned in
  // the low 2^beat_log bits.
  function automatic logic [15:0] lane_mask(logic [3:0] addr, logic [2:0] size,
                                            logic [2:0] beat_log);
    logic [ 3:0] beat_mask;
    logic [ 3:0] lo;
    logic [ 3:0] hi;
    logic [15:0] m;
    beat_mask = ~(4'hf << beat_log);
    lo = addr & beat_mask;
    hi = (addr | size_mask(size) [3:0]) & beat_mask;
    for (int unsigned i = 0; i < 16; i++) begin
      m[i] = (4'(i) >= lo) && (4'(i) <= hi);
    end
    return m;
  endfunction

  // Per-beat response of the reorder buffer. A beat answers SLVERR when a poisoned 64-bit word
  // overlaps its bytes: the words from the beat's address to the end of its aligned transfer
  // (one word, two for a 16-byte beat).
  function automatic logic beat_poisoned(logic [axl_pkg::WordsPerLine-1:0] poison,
                                         logic [axl_pkg::OffW-1:0] addr, logic [2:0] size);
    logic [axl_pkg::OffW-4:0] lo_word;
    logic [axl_pkg::OffW-4:0] hi_word;
    logic [axl_pkg::OffW-1:0] unused_addr;
    unused_addr = addr;
    lo_word = unused_addr[axl_pkg::OffW-1:3];
    hi_word = lo_word | size_mask(size) [axl_pkg::OffW-1:3];
    return poison[lo_word] || poison[hi_word];
  endfunction

  // Response of a beat: SLVERR when poisoned, else the slot's response.
  function automatic axl_pkg::axl_resp_e poison_resp(axl_pkg::axl_resp_e resp, logic poisoned);
    return poisoned ? axl_pkg::AXL_RESP_SLVERR : resp;
  endfunction

  // Response of a slot: a bank error wins; an exclusive read whose bank set the reservation
  // turns OKAY into EXOKAY.
  function automatic axl_pkg::axl_resp_e beat_resp(axl_pkg::axl_resp_e bank, logic excl);
    if (bank != axl_pkg::AXL_RESP_OKAY) return bank;
    return excl ? axl_pkg::AXL_RESP_EXOKAY : axl_pkg::AXL_RESP_OKAY;
  endfunction

  // Partition ID from AxUSER; an ID at or above the configured number of partitions is
  // partition 0.
  function automatic logic [axl_pkg::PartW-1:0] user_part(logic [axl_pkg::UserW-1:0] user,
                                                          int unsigned num_parts);
    logic [axl_pkg::PartW-1:0] part;
    logic [axl_pkg::UserW-1:0] unused_user;
    unused_user = user;
    part = unused_user[axl_pkg::PartW-1:0];
    return (32'(part) >= num_parts) ? '0 : part;
  endfunction

  // Prefetch hint from AxUSER.
  function automatic axl_pkg::axl_pf_hint_e user_pf_hint(logic [axl_pkg::UserW-1:0] user);
    logic [axl_pkg::UserW-1:0] unused_user;
    unused_user = user;
    return axl_pkg::axl_pf_hint_e'(unused_user[axl_pkg::UserW-1:axl_pkg::PartW]);
  endfunction

endpackage
