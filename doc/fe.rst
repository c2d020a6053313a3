Port front end microarchitecture
================================

``axl_port_fe`` turns one AXI4 subordinate port, with the AMBA 5 atomic transactions, into line
requests (``axl_req_t``) toward the crossbar and turns the line responses (``axl_rsp_t``) back
into R beats and B responses. There is one instance per port, parameters ``Cfg``
(``axl_pkg::axl_cfg_t``, default ``CfgGateway``) and ``PortIdx`` (the ``src`` of its requests).
Its ports are those of the architecture document, section "Unit boundaries", "Port front end".

.. contents::
   :local:

Structure
---------

::

        AR                 AW           W                         B
        |                  |            |                         ^
   +----------------+  +-------------------------+   +-------------------------+
   | axl_fe_rd_split|  | axl_fe_wr_asm           |   | axl_fe_wr_resp          |
   | 32-read count, |  | AW queue (4), checks,   |-->| 16 write entries,       |
   | AR queue (32), |  | atomics, WLAST check,   |   | pending counts, B order |
   | two contexts,  |  | line buffer, header     |   | per ID, B register      |
   | checks, split  |  | FIFO (2), payloads (3)  |   +-------------------------+
   +----------------+  +-------------------------+       ^ acks       ^ atomic acks
     |  ^ slot,  |        |  ^ excl slot   |             |            |
     |  | release|        v  |             |             |            |
     |  |        |   +-------------+       |             |            |
     |  |        +-->| axl_fe_excl |       |             |            |
     |  |  excl slot | 8 slots,    |       |             |            |
     |  |            | pin counts  |       |             |            |
     |  |            +-------------+       |             |            |
     |  |  +------------+                  |             |            |
     |  +--| axl_fe_rob |<---------------------------------------------+ (ack forward)
     |     | 32 slots,  | <-- responses, tag kind 0      responses, tag kind 1
     |     | RAM/beat,  |
     |     | R FIFO (2) |--> R
     |     +------------+
     v                                   v
   +---------------------------------------+     axl_fe_spm_map: scratchpad way table
   | axl_fe_req_mux: round robin, bank,    | --> req_o
   | request register (headers), payload   |
   +---------------------------------------+

.. list-table:: Files
   :header-rows: 1

   * - Module
     - Function
   * - ``axl_fe_pkg``
     - reorder-slot and exclusive-slot records, tag encoding, AXI burst arithmetic functions
   * - ``axl_fe_spm_map``
     - registered table: way of scratchpad slot ``k`` and the number of scratchpad ways
   * - ``axl_fe_rd_split``
     - read acceptance counter, AR queue, two split contexts, AXI checks, per-line scratchpad
       decode, split into line requests
   * - ``axl_fe_rob``
     - 32-slot read reorder buffer, slot control: allocation, per-ID predecessor pointers, pick
       and select register, slot attributes and bank responses, slot releases, atomic
       acknowledgements; holds the two modules below
   * - ``axl_fe_rob_byp``
     - the reorder buffer's bypass: candidate registers, the bypass and the late bypass (first
       and second beat, the generator's continuation)
   * - ``axl_fe_rob_rgen``
     - the reorder buffer's R generation: line storage (two RAMs), beat generator, read in
       flight, per-beat poison response, R output FIFO
   * - ``axl_fe_aw_dec``
     - AW queue (head register and FIFO) and the decode of its head: AXI and atomic checks,
       atomic fields, scratchpad window, exclusive-write check, the burst's mode and response
   * - ``axl_fe_wr_asm``
     - burst load, exclusive slot, W merge, WLAST check, atomic operand, per-line scratchpad
       decode, line request; holds ``axl_fe_aw_dec`` and ``axl_fe_wr_req_queue``
   * - ``axl_fe_wr_req_queue``
     - line request header FIFO (two) and write payload store (three)
   * - ``axl_fe_wr_resp``
     - 16 write entries: acknowledgement counts, B ordering per ID, B register
   * - ``axl_fe_excl``
     - eight exclusive slots naming the bank reservations of this port
   * - ``axl_fe_req_mux``
     - round-robin between read and write line requests, bank hash, request register of
       headers (the payload joined from the write assembler on ``req_o``)
   * - ``axl_port_fe``
     - top: connections and response routing


Request tag
-----------

``req.tag`` (6 bits) is returned unchanged in the response. Bit 5 is the kind: 0 names a reorder
slot in bits 4:0 (reads, and atomics that return data), 1 names a write entry in bits 3:0
(writes, scratchpad writes and AtomicStore). The front end routes a response by this bit alone;
``rsp.src`` and ``rsp.op`` are only checked by assertions.

Read path
---------

Acceptance and AR queue
  The splitter counts the reads outstanding: an AR handshake raises the count, the release of
  a burst's last reorder slot (its last beat read out toward the R FIFO, reported one cycle
  later by the reorder buffer) lowers it. ``ar_ready_o`` is high while the count is below 32
  (and from the second cycle after reset), so a port takes 32 AXI reads of any legal length,
  independent of the reorder slots in use; it depends on flops only. Accepted ARs wait in a
  32-entry ``axl_fifo`` without fall-through (registered head), of the AR fields the read path
  uses (``axl_fe_pkg::ar_rec_t``, 72 bits: no AxCACHE, no AWATOP). An AR that finds the queue
  empty and a context free does not enter the queue: it loads into the context in its
  handshake cycle (the bypass of "Split contexts"); any other accepted AR is queued. The queue's
  storage is thus read only through its registered head, and a RAM-based FIFO with the same
  ports and behaviour can replace it. Every accepted AR that has not been fully split is in the
  queue or in a context, so the queue cannot overflow (asserted).

Split contexts and the slot allocation rule
  Two contexts take ARs in AR order from the queue head, or, while the queue is empty, from the
  AR input in its handshake cycle; an empty context (context 0 first) works on that AR in the
  cycle it loads it, so an AR that finds the port idle offers its first line request in its
  handshake cycle. A context's AR is a clock-gated register group (``axl_cg_reg``) loaded only
  when the context loads an AR. A context holds the AR, the page offset of its
  current segment, the beats not yet split and a first-segment flag. Each context counts the
  reorder slots it has allocated and that are not yet released (``held``). One segment is
  offered per cycle, by this rule:

  - the older context offers, unless it holds 16 or more slots (half the reorder buffer) while
    the younger context has a segment to offer: then the younger one offers;
  - the younger context never offers while the older one holds a burst of the same ID, so the
    slots of one ID are allocated in AR order (the reorder buffer's predecessor pointers rely on
    that);
  - a context whose segment was offered and refused by the request multiplexer keeps offering
    it (stable tag and address) until it is taken.

  Slots are filled as they free. A long burst therefore holds at most half the slots while a
  read of another ID waits behind it in the other context; that read gets the free slots until
  it also holds 16, and a lone burst may use all 32. A third AR waits in the queue behind the
  two contexts (head of line): a long burst followed by a second burst of its own ID holds up
  the ARs behind them until the long burst is fully split.

Checks and decode (combinational from each context's view)
  SLVERR: FIXED or reserved burst, WRAP with a length other than 2, 4, 8, 16 or an address not
  aligned to the size, AxSIZE wider than the port, an INCR burst crossing 4 KiB (aligned start
  plus length in bytes, a 17-bit add). DECERR is decoded per line: the burst is in the
  scratchpad window (``addr[39:log2 CacheBytes] == SPM_BASE[39:log2 CacheBytes]``; the window is
  at least 16 KiB and aligned and a burst never crosses 4 KiB, so the whole burst is in or out)
  and the slot of the current line (``addr[log2 CacheBytes - 1 : log2 CacheBytes - log2
  NumWays]`` of the line's address, i.e. ``o[b+s+wayw-1:b+s]`` of the architecture's window
  rule) is at or beyond the number of scratchpad ways. In the legal configurations whose slot
  is smaller than 4 KiB (16 KiB with 8 or 16 ways, 32 KiB with 16 ways) the slot changes inside
  a burst; the per-line decode gives each line its own slot, way and response. No elaboration
  check restricts the slot size. Exclusive read (ARLOCK): 1, 2, 4, 8 or 16 beats, at most 64
  bytes (one line, the reservation granule), address aligned to the total size; any other
  ARLOCK read is a normal read that answers OKAY.

Split into segments
  A segment is the run of beats of one burst inside one line; each segment is one line request
  and one reorder slot.

  - INCR: from the current offset to the line end, ``(64 - aligned offset) >> size`` beats, or the
    rest of the burst.
  - WRAP whose container (``(len + 1) << size`` bytes) is at most a line: one segment of all beats,
    wrapping inside the line (the slot's ``wrap_mask`` is the container mask).
  - WRAP whose container is larger than a line (128 or 256 bytes): the first segment is the
    critical line from the start address to its end, then the following lines of the container,
    wrapping to the container start. A burst that starts in the middle of its critical line ends
    with a second request for the low part of that line. The critical line is always requested
    first.

  A burst that fails a check takes one data-less slot for all its beats (up to 256) and issues
  no request; its beats carry SLVERR and zero data, in order with the other bursts of its ID. A
  line of the window beyond the scratchpad ways takes a data-less slot for its segment's beats
  (DECERR, zero data); the burst's other lines are read.

Line request fields
  ``op`` READ (SPM_READ in the window), ``addr`` the byte address of the segment's first beat (the
  critical byte), ``src = PortIdx``, ``tag`` {0, slot}, ``part = AxUSER[2:0]`` (0 when at or above
  ``NumParts``), ``pf_hint = AxUSER[4:3]``, ``qos = ARQOS``, ``prot = ARPROT``, ``alloc = 1``,
  ``amo_be = 0``, ``excl`` for a one-line exclusive read with ``excl_slot`` from the exclusive
  slots. In the window: ``bank_valid = 1``, ``bank`` = line-address bits ``[b-1:0]`` of the
  current line (they change from line to line of a burst), ``way`` = the table entry of the
  line's slot, and the set bits stay in their place in ``addr``. Outside the window the request
  multiplexer sets ``bank_valid = 1`` and ``bank`` = the bank hash of the line (see "Request
  multiplexer"), so every request leaves with its bank chosen.

Slot reservation
  The splitter presents a segment while the reorder buffer offers a free slot
  (``alloc_avail``) and allocates it in the cycle the request multiplexer takes the request (a
  data-less slot allocates at once). The free slot index is a register that changes only when
  the slot is allocated, so a waiting request keeps a stable tag. Its successor (the lowest
  slot that is free or released in this cycle, the current free slot excluded) is encoded from
  registers in parallel with the splitter's decision, so the allocation, which depends on the
  AR inputs, only selects between keeping the free slot and taking the successor. The read
  ready of the request multiplexer does not depend on the read request's own valid (see
  "Request multiplexer"), so the allocation does not wait for the arbitration either.

  An atomic that returns data also needs a slot. It is granted when the splitter has nothing
  to present (``busy``: no context valid, no AR queued and ARVALID low, from registers and the
  ARVALID input), or in the cycle after a refused atomic request, in which the splitter yields
  (unless it holds a refused request of its own, which it keeps presenting). The grant thus
  never depends on the splitter's decision of the same cycle; neither can starve the other and
  a presented request is never withdrawn.


Read reorder buffer
-------------------

State per slot (32): ``valid`` (reserved), ``arrived`` (line or error present), ``picked``
(committed to the output), a predecessor pointer with its valid bit and a tail bit, the
attributes written at allocation (``rob_meta_t``: ID, first offset, beats, size, wrap mask,
last-of-burst, data-less flag and response, exclusive flag, atomic flag and write entry, read flag and split context) and the bank
response written at arrival (``resp``, ``exokay``, the eight ``poison`` bits). The attributes
and the bank response of each slot are two clock-gated register groups (``axl_cg_reg``),
enabled by the slot's allocation and by its response, so each of those events drives one gate
enable per slot. An atomic's slot that ends without a request (``nd_arrive``) is marked in a
separate flag per slot, which turns the stored attributes into a data-less SLVERR slot.

Per-ID order (predecessor pointers)
  Each slot holds a pointer to its predecessor, the next older slot of its ID that was not yet
  picked when it was allocated, with a valid bit, and a tail bit: the slot is its ID's youngest
  allocated slot. At allocation the predecessor is the one valid, unpicked slot whose ID equals
  the new one (32 parallel 6-bit compares against the registered IDs) and whose tail bit is
  set, encoded from one-hot (``axl_onehot_enc``); that slot's tail bit clears and the new
  slot's sets. A predecessor that is picked in the allocation cycle counts as none. The
  pointer of the free slot is written in every cycle with the predecessor of the request being
  presented, so that its write enable is the registered free-slot index, not the allocation
  decision; a pointer is read only while its slot is reserved, and the one written in the
  allocation cycle is kept. Each cycle a slot whose predecessor is picked (by the select
  register, the bypass or the late bypass: one per cycle) clears its valid bit. Slots of one ID
  are picked oldest first, so a slot whose predecessor has been picked has no older unpicked
  slot of its ID. A slot is eligible when it is valid, arrived, not picked and has no
  predecessor. Responses therefore leave in request order within an ID, while any ID whose
  oldest slot is ready goes ahead of the others: no ID waits behind another ID's oldest slot.
  Storage: 32 x (5 + 2) bits against the 32 x 32 bits of an ordering matrix; an assertion
  checks every pointer (``a_pred_slot``) and the in-order check per ID below is independent of
  the pointers.

Pick and select register
  An ``axl_rr_arb`` over the 32 eligible bits picks one slot per cycle into the select
  register, which holds the generator's load of the slot (``rob_gen_t``: slot number, first
  offset, beats, size, wrap mask, ID, last-of-burst, data-less flag, read flag and context),
  its poison bits and its response (bank error, else EXOKAY for an exclusive read whose bank
  answered ``exokay``, else OKAY; the stored error for a data-less slot). The bypass hands
  the generator the same record for the beats after its second. Picking is the ordering point: the select register and the beat
  generator are in order, so the next slot of an ID may be picked while the previous one is
  still being read out, and a burst of several lines streams without a gap.

Line storage and beat generator
  Two ``axl_ram_2p`` of 32 slots x 256 bits, each holding one half of every slot's line (two
  beats on Gateway, four on Controller), so that each is over the RAM wrapper's 4,096-bit flop
  limit and goes onto six ``fakeregfile_32x46`` macros on ASAP7 (``synthesis.rst``). A
  response writes both RAMs at its slot in the cycle it arrives. The generator holds the slot
  being read, the offset of the next beat, the beats left, size, wrap mask and the slot's poison
  bits; it reads one RAM per cycle (the one that holds the beat, named by the high bit of the
  beat index), and in the next cycle the registered beat index selects the beat from the RAMs'
  outputs into the R output FIFO. A slot is never read in the cycle its line is written. Beat
  addresses follow the AXI rules: the first beat at its (possibly unaligned) address, then
  aligned steps of ``2^size``, wrapping inside the container for a WRAP inside one line. The data of each beat is the whole beat of the line at
  the beat's position; the lanes of a narrow beat carry its bytes. The slot is released when its
  last beat is read; it can be reallocated in the next cycle. A read burst's release is reported
  to the splitter (registered: context and last-of-burst) for its counters.

Per-beat response
  A beat answers SLVERR when its slot's response is not OKAY, or when a poisoned 64-bit word
  overlaps its bytes: the words from the beat's address to the end of its aligned transfer (one
  word for a beat of up to 8 bytes, two for a 16-byte beat). Other beats of the same line keep
  the line's response (OKAY or EXOKAY), as "Poison and error containment" of the architecture
  requires.

R output FIFO and credit
  A two-entry ``axl_fifo`` that falls through when empty drives ``r_valid_o``, ``r_data_o``,
  ``r_o``: a beat pushed into an empty FIFO is on the R channel in the same cycle, and is
  stored only if ``r_ready_i`` is low. Its input is the in-flight beat while the in-flight
  register is full, else the bypass beat (a bypass needs an empty in-flight register), so the
  input select is a register. The generator issues a read only when the FIFO's entries
  plus the read in flight, minus the pop of this cycle, leave an entry; so ``r_ready_i`` low
  stops the generator and nothing is lost, and one beat per cycle is sustained.
  ``r_valid_o`` never depends on ``r_ready_i`` in the same cycle.

Bypass (hit latency)
  ``cfg_rob_cand`` candidate registers (``axl_pkg``: two per bank, so eight on Gateway, two on
  Controller and four at the smoke point) each hold a reserved slot that waits for its
  response, with a copy of its attributes. A response whose tag equals a candidate's slot (one
  5-bit compare per candidate)
  bypasses the line storage when the output path is idle (nothing picked or eligible, no read
  in flight, output FIFO empty) and the slot has no older unpicked slot of its ID: its first
  beat goes from ``rsp_i.rdata`` through the FIFO's fall-through to the R channel in the
  response cycle, and its second beat into the in-flight register, pushed in the next cycle;
  the generator continues with the third beat from the RAM, which was written in the response
  cycle. R is valid in the cycle the response arrives, and a whole line follows at one beat
  per cycle. The line is written to the RAM in every case. Every bypass condition except the
  tag compares comes from registers, and the beat select, the ID, the poison words and RLAST
  come from the candidates' registers (an AND-OR by the compares), so the response's way to
  the R channel selects nothing by its tag through the 32 slots.

  A candidate register is free when empty, or when its slot's response arrives (bypassed or
  not), its atomic ends without a request, or its slot is seen arrived (a response in the
  cycle it was chosen). In each cycle one register takes the lowest-numbered reserved slot
  that waits for its response, has no older unpicked slot of its ID and is no candidate (a
  priority encoder over registered state; its attributes by a select of the slot registers):
  the first free register. A candidate's slot is therefore always a head slot (a slot with no
  older unpicked slot of its ID stays one until it is picked, since a predecessor pointer is
  only ever cleared, and a candidate frees with its response), so no register is ever evicted
  for a slot behind an older one and the bypass condition needs no per-candidate select of the
  head bits through the 32 slots (``a_cand_head`` checks this). A candidate is
  loaded from registered state only: a slot allocated in a cycle joins the waiting set in the
  next one, so no path runs from the AR inputs through the splitter's allocation into a
  candidate register. A response comes at least six cycles after its slot's allocation
  (request register, crossbar, bank S1 to S5), so a slot that finds a free register is a
  candidate in time; a slot that finds none (every register holding a head slot still waiting,
  such as a miss) takes the late bypass or the storage path.

  Why two per bank: a port's head slots that wait for responses are spread over the banks,
  whose responses return in any order among banks, while one bank answers a port's hits in
  request order; two registers per bank cover the oldest waiting head slot of each bank and
  one behind it. The Controller figures with two are under "Verification status"; the front
  end's cell count with two candidates has not been measured on this RTL.

Late bypass
  A response that finds the output path idle but does not bypass (its slot is no candidate, or
  has an older unpicked slot of its ID) is captured: its slot number, and its first and second
  beats, selected from ``rsp_i.rdata`` by the slot's attributes (a select by the tag through
  the 32 slots, into registers only; the second beat into the in-flight data register, which
  nothing reads in that cycle or the next). The path is still idle in the next cycle (nothing
  was sent in the capture cycle; only the captured slot is eligible): when the slot has no
  older unpicked slot of its ID, it takes the output path in place of a pick, exactly as a
  bypass one cycle late: its first beat from the capture register through the FIFO's
  fall-through to R, its second beat into the in-flight register, the generator from the third
  beat. Its R fields come from the slot's registers selected by the registered slot number.
  R is valid one cycle after the response, against four cycles on the storage path (arrival,
  pick, generator, RAM read). A captured slot with an older unpicked slot of its ID takes the
  storage path.

Atomic acknowledgement
  A response for a slot marked atomic also completes the atomic's write entry: the slot's write
  entry number and the bank response are registered and passed to the write entries one cycle
  later (``amo_ack_*``). An atomic whose request was never sent (failed checks, or WLAST wrong)
  marks its slot arrived without data (``nd_arrive``); the slot then answers SLVERR beats.

``rsp_ready_o`` is always high: every slot and entry is reserved before its request leaves, the
RAM write port takes one response per cycle and the crossbar delivers at most one. The
architecture allows a one-cycle stall for colliding writers; this design has none.


Write path
----------

AW queue and burst load
  Four entries: a head register (a clock-gated group) and a three-entry ``axl_fifo`` behind it;
  an AW is at the head one cycle after its handshake, and the head refills from the FIFO, or
  from the AW input when the FIFO is empty, in the cycle it is taken. The head decode, the
  exclusive check and the burst load thus start from flops, not from a read pointer's select.
  The head is decoded and loaded into the
  current-burst register when a write entry is free: in the cycle the last W beat of the previous
  burst is taken (no gap), or, for an atomic that returns data, when the assembler is idle and
  the reorder buffer grants a slot (the slot request then depends on registered state only). The
  load allocates the write entry, which records the AWID and the response decided here.

Decode of the AW
  - Normal write: the read-path checks (SLVERR). The scratchpad slot is decoded per line while
    the beats arrive: a line of the window beyond the scratchpad ways is not issued and makes B
    DECERR; the burst's other lines are written.
  - Exclusive write (AWLOCK, not atomic): legal per the rules of the exclusive read (at most one
    line), and an exclusive slot holds this ID with the same address, size and length (see
    "Exclusive slots"). Then the write goes to its bank with ``excl = 1`` and that slot; B is
    EXOKAY when the bank acknowledges it with ``exokay = 1`` (it passed and was performed), else
    OKAY. Otherwise (no matching slot, illegal, over one line) the write fails here: mode DROP,
    nothing is issued, B OKAY in its ID's order. A one-line exclusive write into a scratchpad
    slot beyond the scratchpad ways answers DECERR.
  - Atomic (AWATOP not 0): AtomicStore (``01``), AtomicLoad (``10``) with ADD, CLR, EOR, SET,
    SMAX, SMIN, UMAX, UMIN in AWATOP[2:0] (mapped one to one onto ``axl_amo_op_e``), in either
    endianness (AWATOP[3] is ``req.amo_be``: the atomic unit reverses the operand bytes and
    computes in big-endian order), AtomicSwap (``110000``), AtomicCompare (``110001``). Legal
    sizes: Store, Load and Swap 1, 2, 4 or 8 bytes in one beat (AWSIZE 0 to 3, AWLEN 0);
    Compare 2, 4, 8 or 16 bytes outbound: in one beat (AWSIZE 1 to 4, at most the port width,
    AWLEN 0), or 16 bytes in two beats of a 64-bit port (AWSIZE 3, AWLEN 1). SLVERR for: a
    reserved AWATOP, any other length or size (a 32-byte Compare among them), AWLOCK set, a FIXED
    or reserved burst, the scratchpad window, an address not aligned to the operand (half the
    outbound size for Compare), and a two-beat Compare with INCR that does not start at its
    16-byte aligned address.
  - A burst that fails, and a failed exclusive write, are in mode DROP: the W data is consumed and
    nothing is issued; B comes once the last beat has been consumed.

W merge and line buffer
  W beats follow AW order (AXI4 has no write interleaving); ``w_ready_o`` is low until the burst
  is loaded and while the payload store or the header FIFO is full. For each beat the assembler
  computes its address by the AXI rules, its position in the line and the byte lanes of its
  address and size (from the address to the end of its aligned transfer); the beat's strobes,
  masked to those lanes, merge it into a 64-byte line buffer with byte strobes. The last beat of a
  segment (same segment rule as the read path) pushes the line request and clears the strobes: its
  command (``axl_pkg::axl_req_cmd_t``, every field but the payload) into a two-entry header FIFO
  toward the request multiplexer, its payload (``axl_pkg::axl_req_data_t``: the merged line, buffer
  plus this beat, its strobes and ``amo_cmp``) into the payload store. Write bursts to different
  lines therefore leave one line request per line, back to back, without waiting for
  acknowledgements.

Write payload store
  Three entries, each a clock-gated register group written once by its push. The payload is held
  only here, not in the multiplexer's request register: an entry stays in use from its push until
  its request leaves the front end (``req_valid_o`` and ``req_ready_i`` with the write in the
  register's output entry), when the multiplexer releases it. Requests leave in push order, so the
  oldest entry belongs to the oldest write request in the register, and ``req_o`` takes its
  payload from there. A push needs a free entry and room in the header FIFO (``w_ready_o``, from
  flops); each header in the FIFO holds an entry (asserted). An entry lives at least three cycles
  (push, request register load, ``req_o``), so three entries sustain one line request per cycle,
  as with one-beat writes to different lines; with the crossbar stalled, W stops after three
  assembled lines.

WLAST check and recovery
  The beat count of every write burst comes from AWLEN: the burst ends on its (AWLEN+1)-th
  beat whatever WLAST says, and the next beat belongs to the next burst. WLAST is checked on
  every beat: WLAST on a beat other than the last, or no WLAST on the last beat, marks the burst
  as faulty. A faulty burst is answered SLVERR on B, once and in its ID's order like any other
  response, and nothing is written from the beat where the fault is seen on: that beat's line
  and every later line of the burst issue no request (their beats are consumed and dropped up
  to the counted last beat). When the fault is seen before the burst's first line request is
  issued (a burst of one line, or a fault within the first line), the burst writes nothing.
  Lines of a multi-line burst issued before the faulty beat stay written (see "Limitations").
  An atomic with a wrong WLAST on any of its beats issues no request (its R slot, if any,
  answers SLVERR).

  Because the count never depends on WLAST, a port recovers at once after a faulty burst
  whenever the requester sends the right number of beats (AWLEN+1): the following burst starts
  on the following beat and is written normally. A requester that sends a wrong number of
  beats is outside the AXI protocol; the front end cannot tell where its bursts end, and every
  later burst on the port takes its beats misaligned until the requester is reset.

  A wrong WLAST is the requester's protocol error, not a design error: the assembler flags it
  (``cur_fault_q``, raised on the faulty beat and held to the end of the burst, and the SLVERR
  event to the write entry) and fires no assertion on it; an assertion on WLAST belongs in the
  requester-side protocol checker.

  Timing: the last-beat flag ``cur_last_q`` is a register, set at the burst load from AWLEN = 0
  and at each beat from the beat counter (remaining count = 2); the check on a beat is one XOR
  of WLAST with that flag, ORed with the fault flag, gating the line request push.

Write line request fields
  ``op`` WRITE (SPM_WRITE in the window), ``addr`` the line address, ``tag`` {1, entry},
  ``wdata``/``wstrb`` at the line's byte lanes, ``alloc = AWCACHE[3]``, ``part``, ``pf_hint``,
  ``qos``, ``prot = AWPROT``, ``amo_be = 0``, ``excl``/``excl_slot`` for an exclusive write, and
  the scratchpad fields of the current line as for reads.

Atomic request
  One AXL_OP_ATOMIC request with ``addr`` the exact AWADDR, ``alloc = 1``, ``amo_op``,
  ``amo_size`` (log2 of the operand bytes; for AtomicCompare half the outbound size),
  ``amo_ret`` (Load, Swap, Compare), ``amo_be``, the operand in ``wdata`` at the lanes of AWADDR
  (repeated in every beat position; ``wstrb`` marks only the operand bytes), and ``tag`` {0, slot}
  when data returns, else {1, entry}.

AtomicCompare data placement
  The AMBA AXI protocol specification (section "Atomic transactions", AtomicCompare data and
  alignment rules): the outbound data holds the compare value and the swap value, each half the
  outbound size; the compare value is the half at the transaction address and the swap value
  the other half, whether AWADDR is aligned to the outbound size (compare value in the lower
  half) or is its midpoint (compare value in the upper half); the data sits on the byte lanes
  of its addresses as for any write.

  - One beat (2 to 16 bytes, at most the port width): the front end moves the swap value onto
    the lanes of AWADDR (byte lane ``i`` of the operand is lane ``i XOR 2^amo_size`` of the
    beat) and puts the compare value into ``amo_cmp`` at its lanes of the 64-bit word that holds
    AWADDR, other bytes zero. A 16-byte Compare on a 128-bit port is one 8-byte compare word
    and one 8-byte swap word.
  - Two beats (16 bytes on a 64-bit port, AWSIZE 3, AWLEN 1): the beats follow the address
    order from AWADDR, INCR from the 16-byte aligned address or WRAP from either half, so the
    first beat (at AWADDR) is always the compare value and the second the swap value. The first
    beat is held in a register and the request leaves with the second: ``amo_cmp`` the first
    beat, ``wdata`` the second at the lanes of AWADDR, ``amo_size = 3``.
  - 32-byte Compare (outbound data larger than 16 bytes): SLVERR, nothing written.

Atomic responses
  An atomic that returns data holds a reorder slot (attributes: AWID, AWADDR's offset, one beat,
  last) and answers on R with the AWID, as the same specification section requires: the read
  data is the beat of the old line at the position of AWADDR, so the original value is on the
  lanes of the address (the inbound data, half the outbound size for Compare). Its response
  completes both the slot and, through the reorder buffer, the write entry: B follows. A failed
  atomic that returns data holds a data-less slot with its inbound beat count (AWLEN + 1, half of
  it for Compare) that may send its SLVERR beats once the W data has been consumed. AtomicStore
  gives only B. AMBA requires that an atomic uses an ID with no other transaction outstanding;
  the front end does not rely on it (its R slot is ordered with the reads of that ID from the
  cycle it is allocated).


Write entries and B
-------------------

Sixteen entries, one per write burst (16 writes outstanding, plus four AWs queued and one being
assembled). Per entry: ``valid``, ``done`` (last W beat consumed), a 7-bit pending count (line
requests pushed minus acknowledgements; at most 64 lines per burst), the AWID, the response and a
row of a 16 x 16 ordering matrix built like the reorder buffer's (older valid entries of the same
ID). A line request pushed raises the count; an acknowledgement (``rsp`` with tag kind 1, or the
forwarded atomic acknowledgement) lowers it, and a SLVERR or DECERR in it becomes the burst's
response; an acknowledgement with ``exokay`` (an exclusive write, one line) turns OKAY into
EXOKAY. The assembler reports its own errors for the entry (a DECERR line, a WLAST fault),
which merge the same way. An entry is complete when ``done`` and the count is zero: every line
of the burst has been acknowledged, i.e. ordered at its bank ("Ordering and completion").
Complete entries with an all-zero row compete in an ``axl_rr_arb``; the winner enters the B
register (loaded when empty or being taken) and the entry is released, clearing its column. B
therefore keeps AW order within an ID, and IDs may overtake.

Exclusive slots
---------------

The pass or fail decision of an exclusive write is the bank's, at its S3 ordering point
(architecture, "Exclusive accesses"): the bank keeps one reservation ``{valid, line}`` per
``(port, slot)``. ``axl_fe_excl`` keeps the other half: eight slots of ``{ID, address, size,
length}`` that pair an exclusive write with the exclusive read of its ID.

- A one-line exclusive read takes the slot of its ID, else the lowest free slot, else the slot
  at or after a round-robin victim pointer, and is sent with ``excl = 1`` and that
  ``excl_slot``; the slot's attributes are stored when its request is taken.
- An exclusive write at the AW queue head whose attributes equal a slot's is sent with
  ``excl = 1`` and that slot when it is loaded; the load consumes the slot (a second exclusive
  write without a new exclusive read fails in the front end). One that matches no slot fails in
  the front end (no bank write, OKAY in its ID's B order).
- EXOKAY on R comes from ``rsp.exokay`` of the exclusive read, on B from the write's
  acknowledgement with ``exokay = 1``.
- Scratchpad window: the same rules. A one-line exclusive read of the window is sent as an
  SPM_READ with ``excl = 1`` and its slot, an exclusive write that matches its slot as an
  SPM_WRITE with ``excl = 1`` and that slot, and the bank decides them as cacheable ones
  (architecture, "Exclusive accesses"); one that matches no slot fails here (OKAY, nothing
  written), as a cacheable one. A one-line exclusive access to a line beyond the scratchpad
  ways is answered DECERR without a request and takes no reservation in the bank.
- Exclusive accesses over one line (128 bytes) answer OKAY on the read (sent as a normal read,
  no slot) and fail on the write.

Slot reuse hazard
  The bank compares the slot's reservation with the write's line, so a slot must not be given
  to a read of another ID between an exclusive write's check and the write's decision at its
  bank's S3: that read could set the same slot to the same line and make the write pass on a
  reservation that is not its own, or set it to another line and make the write fail on a
  reservation that was never cleared. Leaving the front end in order does not end the hazard:
  the crossbar keeps the order per source and bank, but the bank orders only requests to one
  line (architecture, "Ordering and completion"), so a later read of another line can commit
  at S3 while the write waits or is replayed. A passing check therefore pins its slot until
  the bank has acknowledged the write (or the write ends without a request). The slot of each
  exclusive write request is kept with its write entry, the acknowledgement's tag, from the
  request's issue to its acknowledgement. The pin is a count (five bits: at most the port's 16
  write bursts are between check and acknowledgement), and a read of another ID never takes a
  pinned slot nor the slot that the write at the AW queue head would take this cycle. A check
  that would pin a seventh slot waits at the AW queue head (``chk_room``) until an
  acknowledgement unpins one, so at most six slots are pinned and, with the AW head's, at least
  one remains for the victim choice. A read of the same ID may take its own pinned slot: its
  S3 decision may come before or after the older write's; before, it refreshes the reservation
  of the same line or moves it to another line (the older write then fails), after, the write
  has been decided on the older reservation; all are legal outcomes, since a new exclusive read
  of an ID starts that ID's sequence again.
  When a read takes a slot in the cycle the same ID's write consumes it, the read's set wins.

Exclusive slot of a read that waits
  The read's ``excl_slot`` is chosen combinationally each cycle and may change while its request
  waits for the request multiplexer (a write check consumed the ID's slot meanwhile); the value
  stored is the one sent, in the cycle the request is taken.


Request multiplexer
-------------------

A round robin of two inputs (read, write) loads the request register when it has room: when
both request, the one that did not load last wins; the priority moves only on a load, so each
source is served within two loads (the order of an ``axl_rr_arb`` of two). Each source's ready
depends on the register's room and the other source's valid, never on its own valid, so the
read splitter's allocation, which waits for its ready, does not pass through the arbitration of
its own request. Requests leave in the order they enter the register. ``req_valid_o`` and the
header fields of ``req_o`` come from the register; the payload of a write or atomic from the
write assembler's payload store (its oldest entry, a register), zero for a read.

Bank selection
  Beside the arbitration, each source's request gets its bank: a scratchpad request keeps the
  bank of its window line (``bank_valid`` already set), every other request gets
  ``bank[i] = line[i] ^ ^(line[b+31:b] & HASH_MASK[i])`` of its line address (architecture,
  "Bank hash"; one 32-bit AND and a five-level XOR tree per bit, from the split context or the
  write request FIFO), and ``bank_valid`` is set. The grant only selects between the two routed
  requests. The crossbar therefore arbitrates on a registered bank index and does not hash port
  requests itself.

Request register
  A spill register of two entries of headers, each with a write flag (its payload is in the
  payload store): entry A drives ``req_o``, entry B takes the request loaded in a cycle in which A
  stays full, and A refills from B before a new request is taken. Each entry is a clock-gated
  register group, so the load decision, which depends on the AR inputs through the splitter,
  drives one gate enable per entry. Its input ready is a flop, so ``req_ready_i`` (the crossbar's
  arbitration) reaches only this register and the payload release, and never the splitter, the
  reorder buffer's allocation or the write assembler in the same cycle. One request per cycle; the
  first request of an AR that finds the port idle is loaded at its handshake edge (edge 0) and is
  valid at ``req_valid_o`` in cycle 1.

Queues and depths
-----------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Depth
     - Reason
   * - Reads outstanding (counter)
     - 32
     - reads accepted per port, any length (specification)
   * - AR queue
     - 32 (+ two split contexts)
     - every accepted AR waits here until a context takes it
   * - Reorder slots
     - 32
     - line requests in flight (a line each)
   * - R output FIFO
     - 2, falls through when empty
     - one beat per cycle with a one-cycle RAM read; bypass beat on R in the response cycle
   * - AW queue
     - 4 (+ current burst)
     - AWs ahead of their W data
   * - Line request header FIFO (write)
     - 2
     - lines of one burst back to back while the multiplexer serves reads
   * - Write payload store
     - 3
     - payloads of write requests pushed and not yet sent (header FIFO and request register)
   * - Request register (spill register of headers)
     - 2
     - one request per cycle with a ready from a flop toward the crossbar
   * - Write entries
     - 16
     - writes outstanding per port (specification); with the current burst and the AW queue a
       port accepts 21 AWs while B is held off
   * - Exclusive slots
     - 8
     - reservations per port (specification)

With R held off a port accepts 32 ARs of any length (plus up to two whose last beats are in the
R output FIFO, already released). The one-off sanity bench of "Verification status" accepted 32
of 40 four-line reads; no test of ``make test`` measures it yet (the acceptance test belongs to
the verification side). The splitter asserts the bound (``a_out_bound``, ``a_queue_bound``).


Backpressure and deadlock freedom
---------------------------------

- ``ar_ready_o`` falls at 32 reads outstanding, ``aw_ready_o`` when the AW queue is full;
  ``w_ready_o`` is low until the burst's AW is loaded and while the payload store or the header
  FIFO is full. W
  data that comes before its AW waits, which the AXI handshake rules allow.
- ``req_ready_i`` low holds the request register; the splitter and the write FIFO keep their
  requests (the offering context and the tag of a waiting read request are stable).
- ``r_ready_i`` low stops the beat generator by the FIFO credit; ``b_ready_i`` low holds the B
  register. Responses keep arriving into reserved slots and entries.
- Every request has its slot or entry before it leaves, and responses are always accepted, so a
  bank stall cannot block the response path and the front end never waits on a response to free
  space for that same response. A W burst in progress blocks only the write path.
- Slots free without any new AR: a context that yields (16 slots held) always has the other
  context taking the free slots, and a context blocked behind the older one of its ID resumes
  when the older one is fully split, which needs only free slots. An exclusive read never waits
  for a slot (at most six of eight are pinned). An exclusive write whose check would pin a
  seventh slot waits at the AW queue head only for acknowledgements of exclusive writes already
  sent to their banks, which need nothing behind it.


Reset
-----

``ar_ready_o`` and ``aw_ready_o`` are low during reset and in the first cycle after it (a flag
flop in the splitter and the assembler): the top level synchronizes the reset, so a manager may
present AR or AW up to two cycles before the front end leaves reset, and a handshake then would
be lost. Requests accepted while the banks still sweep their tags after reset wait in the
front end (the banks hold ``req_ready`` low meanwhile).

``rst_ni`` (asynchronous, active low) clears every control register: slot and entry vectors,
ordering matrices, free-slot registers, the outstanding-read and held-slot counters, context
valid bits and age, burst registers, generator, select and output valid bits, FIFO pointers,
exclusive slot valid bits and pin counts, the victim pointer, the burst's last-beat flag and
WLAST fault flag, the bypass candidates' valid bits and slots, the data-less marks of the slots,
the payload store's pointers and count, the request register's occupancy and the round-robin
priority. Datapath registers (attributes, line buffer, RAMs, payload registers) are not reset
and are written only under their enables; nothing reads them before they are written. Most of
them are clock-gated register groups (``axl_cg_reg``): per reorder slot its attributes and its
bank response, the select, generator and candidate payloads, the bypassed second beat, the
late bypass's first beat, each
split context's AR, each exclusive slot's attributes, the current write burst's attributes, the
line buffer, each write payload entry and each request register entry.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Front end action
   * - FIXED/reserved burst, bad WRAP, AxSIZE over the port, 4 KiB crossing
     - no request; R: SLVERR on every beat; W: data consumed, B SLVERR
   * - A line in a scratchpad slot at or beyond the scratchpad ways (decoded per line)
     - no request for that line; DECERR on its R beats, or B DECERR (other lines written)
   * - Unsupported atomic (see "Decode of the AW"), atomic to the window, 32-byte Compare
     - no request; B SLVERR, and SLVERR R beats for Load, Swap, Compare
   * - WLAST on a beat other than the (AWLEN+1)-th, or missing on that beat
     - burst faulty: no request from the faulty beat on (beats consumed and dropped), B SLVERR;
       the burst still ends on its (AWLEN+1)-th beat and the next beat starts the next burst
   * - Illegal exclusive access, or over one line
     - read: OKAY (normal read, no slot); write: OKAY, nothing written
   * - Exclusive write without a matching slot
     - OKAY, nothing written, in its ID's B order
   * - Bank SLVERR or DECERR on a read or atomic
     - that response on the beats of that line (and on B for an atomic)
   * - Poisoned 64-bit word in a read's line (``rsp.poison``)
     - SLVERR on each R beat that overlaps a poisoned word
   * - Bank SLVERR or DECERR acknowledging a write
     - that response on B


Timing per stage
----------------

Hit latency (architecture, "Hit-latency budget"). The front end adds no cycle of its own on the
way in and none on the way out:

- Edge 0 (AR handshake): in the cycle before it, the AR bypasses the empty AR queue into
  context 0's view; the checks, the segment, the exclusive slot choice, the slot
  allocation and the bank hash are computed from ``ar_i``, and the request register loads at
  the handshake edge. The crossbar sees ``req_valid_o`` in cycle 1. What each register holds
  after edge 0: the request register the first line request (with its bank), context 0 the AR
  and its next segment, the reorder buffer the reserved slot (attributes, ordering row, new
  free slot).
- Response cycle: the crossbar's response register drives ``rsp_i``; the bypass compares the
  tag with the eight candidate slots and selects the first beat of the line (a 4:1 beat select
  on Gateway, by the matching candidate register) and the R output FIFO passes it through to
  ``r_valid_o`` and ``r_data_o`` in the same cycle; the RAM write, the in-flight register
  (second beat) and the generator state load at the following edge. R is valid in the cycle
  the response arrives.

Measured with ``make test``, ``gateway/perf_hit_latency``: 7 cycles from the AR handshake to R
valid (the test's figure, worst and mean over 32 reads), 8 to the first R handshake; before this
revision's changes the same test gave 9 (10 to the handshake). The front end's two savings are
the request register at the AR handshake edge and the R FIFO fall-through. The goal of 7 to the
R handshake would need a cycle from the crossbar or the bank.

The AR-side paths start at ``ar_i`` (400 ps input budget of the synthesis constraints): the
queue bypass and the context select (two 2:1 levels), the page check (17-bit add) and the
segment length into ``alloc_fire``; after ``alloc_fire`` only selects and gate enables: the
free-slot register takes the successor encoded beforehand (a 2:1 select), the slot vectors one
AND-OR each, the slot's attribute group and the candidate register a gate enable each, and the
request register's entries a gate enable each. In parallel: the bank hash (an AND and five XOR
levels) into the request register, the 32 6-bit ID compares into the free slot's ordering row
and the exclusive slot choice. The atomic's slot grant depends on ARVALID only (``busy``), not
on the splitter's decision. The R side is the tag compares with the candidates, the AND-OR of
their registers, the 4:1 beat select and the FIFO's fall-through select, toward the 400 ps
output budget; the late bypass's capture is a select of the slot's attributes by the tag into
registers, and its R fields a select by the registered slot number into the same OR.

Synthesis figures (slow corner ``WC``, before placement, ideal clocks; setup target at least
+200 ps on every path, hold met at ``BC``):

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 10 12 9 34

   * - Run
     - Cells
     - Flops
     - Std um2
     - WNS (ps)
     - Failing
     - Worst path; register to register; hold
   * - ``make synth-units SYNTH_UNITS=port_fe`` (Gateway, flat), before
     - 67,355
     - 10,963
     - 9,088
     - -56.8
     - 125
     - ``rsp_i`` to ``r_o`` (bypass, 32:1 select by the tag, 7 buffers on the tag); register
       +489.0 (AR queue read pointer to the free-slot register); hold +31.0
   * - the same, four candidates, no late bypass
     - 59,437
     - 10,523
     - 8,301
     - +234.8
     - 0
     - ``rsp_i`` to ``r_o`` (candidate tag compares, 8 logic levels), ``r_data_o`` +286.9;
       AR side +251.9 (``ar_i`` to the candidate registers' attributes), to the request
       register +302.1; register +361.8 (AR queue read pointer to a candidate register's
       attributes); hold +31.5
   * - the same, with the late bypass and eight candidates (this design)
     - 70,214
     - 10,817
     - 9,408
     - +222.4
     - 0
     - ``rsp_i`` to ``r_data_o`` (candidate tag compares, 10 logic levels), ``r_o`` +236.1;
       AR side +329.4 (``ar_i`` to the candidate registers' attributes); register +382.3
       (AR queue read pointer to a candidate register's attributes); the late bypass's
       capture register +527.3; hold +31.9
   * - hierarchical (``SYNTH_HIERARCHICAL = 1``, Controller), before
     - 70,483
     - 11,180
     - 9,547
     - -165.8
     - 436
     - ``ar_i`` to the free-slot register through the splitter, the allocation and the
       encoder (32 logic levels); register -98.3 (AR queue read pointer to the same register)
   * - the same, four candidates, no late bypass
     - 57,541
     - 10,384
     - 8,239
     - +199.8
     - 0
     - register to register: the AR queue's read pointer through its 32-entry head select,
       the splitter and the multiplexer's write ready into the write entries' exclusive slot
       numbers (``wr_excl_slot_q``, 27 logic levels), 0.2 ps under the +200 ps target;
       ``rsp_i`` to ``r_valid_o`` +220.3; no path from ``ar_i`` among the 30 worst endpoint
       groups; hold +31.0
   * - the same, with the late bypass and eight candidates (this design)
     - 68,536
     - 10,614
     - 9,325
     - +153.2
     - 0
     - under the +200 ps target: register to register, the AR queue's read pointer through
       the splitter and the allocation into the candidate registers' slot numbers
       (``cand_slot_q``, 27 logic levels), +180.5 into their attribute groups' gate enables;
       ``rsp_i`` to ``r_valid_o`` +159.4, to ``r_o`` +187.9, to ``r_data_o`` +190.7 (the eight
       tag compares); the exclusive slots' gate enables +189.7, ``wr_excl_slot_q`` +258.5;
       hold +31.0

Every run has 12 ``fakeregfile_32x46`` macros (the line storage, 989 um2). The hierarchical
runs keep the front end's modules apart, as the whole top level does (``synthesis.rst``), and
do not optimize across them; they reproduce the allocation path of the whole top level's worst
paths. They were run outside ``make`` (a flow configuration like ``syn/units/port_fe.mk`` with
``SYNTH_HIERARCHICAL = 1`` and ``AXL_CFG := controller``, through ``syn/synth_unit.sh``); no
make target reproduces them. On the earlier design the script's per-unit table step failed
(its statistics listed no top module) after synthesis and timing had finished: that row's
figures are the statistics' totals and its ``sta_setup.txt``. Placement, routing and wire
delay have not been run.

Other stages:

- Pick: each slot's predecessor valid bit, the 32-input round-robin arbiter (prefix-OR,
  logarithmic depth) and a 32:1 select of the attributes into the select register; the
  predecessor clear is a 32:1 select of the picked slots by each pointer. The pick depends on
  ``r_ready_i`` through the credit and ``gen_final``.
- Beat response: two bit selects of the slot's eight poison bits by the beat address, one OR,
  into the in-flight register.
- Write path: a W beat's lane mask and the byte merge (one 2:1 select per byte) into the line
  buffer and the payload store; the WLAST check (WLAST XOR the registered last-beat flag, OR the
  fault flag) and the per-line slot decode (a 4-bit compare) gate the push. The burst load
  decodes the registered AW queue head and includes the exclusive slot check (8 parallel
  55-bit compares).
- Exclusive slots: the read's slot choice (8 ID compares, three 8-bit priority encoders, one of
  them over the rotated candidates) feeds only the request payload and the slot registers.

No stage loops over an array; every search over 32 or 16 entries is a parallel compare or
a logarithmic encoder or arbiter on registered vectors.


Throughput
----------

- R: one beat per cycle, also across lines of one ID and across IDs (the next slot is picked while
  the current one streams). One-off sanity bench outside the repository, Gateway, 200 single-line
  reads with an 8-cycle bank, one or two IDs: 800 beats in 814 cycles.
- Requests: one per cycle from the register; reads and writes alternate when both wait.
- W: one beat per cycle, bursts back to back; an atomic that returns data waits for an idle
  assembler (one cycle).

Assertions
----------

Every module ends with its assertions (disabled under ``SYNTHESIS`` or ``AXL_ASSERT_OFF``):

- handshake stability on the AW queue output, the internal read request (tag and address), the
  write request header FIFO, ``req_o``, R and B;
- splitter: at most 32 reads outstanding and no underflow of the count, no AR queue overflow,
  queue entries plus busy contexts within the outstanding count, held-slot counts within the
  reorder buffer and without underflow, two contexts never allocating for the same ID out of
  age order, a held offer still present, non-zero beat counts, segments inside one line, no
  offer without ``busy``;
- reorder buffer: one allocator per cycle, allocation only into a free slot, stable free-slot
  register, a response only to a reserved slot without data yet and not data-less, one-hot picks
  and releases, no pick of a slot with an older unpicked slot of its ID, no release of an
  unpicked slot, no output FIFO overflow and no collision of bypass and RAM data, and an
  in-order check per ID independent of the pointers (allocation sequence numbers: a released slot
  has no older reserved slot of the same ID);
- write entries: allocation into a free entry, issue, done and error events only for live
  entries, no acknowledgement without a pending request (no counter underflow), no counter
  overflow, one-hot release of an eligible entry;
- exclusive slots: one-hot set, at most one matching slot, at most one slot per ID, a victim
  always found, a read of another ID never taking a pinned or checked slot, pin counts without
  overflow or underflow, a check only for a tried write, a loaded check always with room, at
  most six slots pinned, one exclusive request per write entry at a bank;
- request multiplexer: never both sources loaded in one cycle, the skid entry never full with
  the output entry empty, every request with its bank;
- assembler: every header in the header FIFO with its payload entry, no payload released
  without one, no line request on or after a faulty WLAST beat of a burst, the fault flag only
  inside a burst, the last-beat flag equal to a remaining count of one, atomic bursts of one
  beat (two for the two-beat Compare), stable atomic slot requests; no assertion on the
  requester's WLAST (a protocol error is answered, not asserted);
- top: responses carry this port's ``src`` and an op of the kind named by the tag; known values
  on every control output.

Parameter checks (``AXL_ELAB_CHECK``): a legal configuration, ``PortIdx < NumPorts``, port width
64 or 128, slot and entry numbers that fit the tag, scratchpad slot bits above the bank bits,
eight exclusive slots filling the slot index.


Limitations
-----------

- Faulty WLAST: lines of a multi-line burst whose last beat came before the faulty beat have
  already been issued and stay written (only a buffer of a whole 4 KiB burst would avoid it);
  B is SLVERR all the same. A burst of one line, or one whose fault is in its first line,
  writes nothing.
- A requester that sends a number of W beats other than AWLEN+1 is outside the AXI protocol:
  the front end counts beats from AWLEN, so that burst and every later burst of the port take
  misaligned beats.
- The scratchpad way table follows ``SPM_WAYS`` one cycle late; the drain step guarantees that no
  access to the window is in flight when it changes.
- A WRAP read or write that starts in the middle of its critical line requests that line twice.
- The AR queue holds its 32 entries in flops (``u_rd_split.u_ar_queue``, an ``axl_fifo`` of 32 x
  72 bits without fall-through, read only through its head, so that a RAM-based FIFO with the
  same ports can take its place; its 32-entry head select is on the front end's worst
  register paths, above), and the reorder buffer line storage is 32 slots of a line in two-port RAMs behind the
  wrapper (flops in simulation, fakeregfile macros on ASAP7).
- Only a bypass candidate's response bypasses the line storage in its own cycle (see
  "Bypass"): with more than eight slots waiting for their responses, a response for one of the
  others on an idle output path reaches R one cycle after it arrives ("Late bypass").
- The eight candidates and the late bypass cost about 10,800 cells and 1,100 um2 of standard
  cells in the flat unit synthesis (70,214 against 59,437 cells, not broken down by part; the
  added logic is four candidate registers with their first-beat selects, the late bypass's
  two beat registers and its selects by the tag and by its slot), and the hierarchical
  Controller run is at +153.2 ps, under the +200 ps target (table above: the allocation into
  the candidate registers, and ``rsp_i`` through the eight tag compares to the R outputs).
  The flat run of the make target meets the target (+222.4 ps).
- Every module of the front end is under 600 lines: the reorder buffer is split into its slot
  control (``axl_fe_rob``), bypass (``axl_fe_rob_byp``) and R generation (``axl_fe_rob_rgen``),
  the write assembler into the AW queue and decode (``axl_fe_aw_dec``), the assembler itself
  (``axl_fe_wr_asm``) and the line request queue (``axl_fe_wr_req_queue``).
- A third AR waits behind the two split contexts in AR order (see "Split contexts").
- The AR-to-request path starts at the port's AR inputs and the R channel falls through from
  ``rsp_i``: both meet 500 MHz in synthesis before placement (above), with no layout run.


Verification status
-------------------

Bypass candidates from the configuration (two per bank, loaded from registered state), the
crossbar's depths from the configuration, the one request command record and the per-ID
predecessor pointers, on the integrated RTL of this release (rebased; commits up to the
predecessor pointers): every line of ``dv/tests/tests_controller.list`` (62 runs, ``make
BUILD=... build/.../test/controller/<test>.<seed>.res``, ``COVERAGE=1``) passed except
``port_user``, which fails as ``dv/tests/known_failures.list`` says ("PMU_OCC0 11 after 12
lines of port 0"). Controller figures, seed 1: ``perf_hit_latency`` 7 cycles,
``perf_hit_bw`` 1.999, ``perf_hit_under_miss`` 0.806, ``perf_miss_bw`` 0.270,
``perf_miss_bw_dirty`` 0.272, ``perf_miss_latency`` 119, ``perf_atomic`` 2.000. On a Gateway
build of the same RTL plus the removal of the candidate eviction (``COVERAGE=1``), seed 1:
``perf_hit_latency`` 7 cycles, ``perf_hit_bw`` 3.995, ``perf_miss_bw`` 0.980,
``perf_hit_under_miss`` 0.994, ``perf_miss_bw_dirty`` 0.958, ``perf_atomic`` 2.000,
``perf_prefetch`` 92.292%, each equal to the figure of the last release
(``dv/tests/perf_release.tsv``; the current RTL gives 0.992 in ``gateway/perf_hit_under_miss``,
seed 1, on the clean-clone ``.ci/run`` of this release); 25 of the 61 lines of
``dv/tests/tests_gateway.list`` were run and passed (``smoke``, ``random`` seeds 1 to 3,
``backpressure`` seeds 1 and 2, ``reset``, ``errors``, ``rand_init``, ``races``, ``atomics``,
``exclusives``, ``spm``, ``selftest``, ``random_amo``, ``id_order``, ``excl_race_id``,
``pf_table`` and the seven performance tests above); the other 36 were not run (time). With the
reorder buffer and the write assembler split into their modules (``COVERAGE=0`` build): every
line of the
Controller list passed except ``port_user`` (the same check), and every ``PERF`` line of the
Controller's performance tests equals that of the build before the split; every line of
``dv/tests/tests_smoke.list`` (63 runs) passed except the four that
``dv/tests/known_failures.list`` names for the smoke point (``port_user``, ``maint_clean_wb``
"case 2 never reached", ``sw_driver`` "PMU read misses 6, expected 16", ``pf_age`` "16
prefetches issued, expected 2"), with ``perf_hit_latency`` 7 cycles, ``perf_hit_bw`` 2.999,
``perf_hit_under_miss`` 0.981, ``perf_miss_bw`` 0.542 and ``perf_miss_bw_dirty`` 0.530. The
smoke list was not run before the split, and the Gateway lists not after it. ``make lint`` and
``make elab`` of the front end, the crossbar and the Controller top passed on the split RTL.

The front end described here (clock-gated groups, eight bypass candidates, late bypass, AR
queue without fall-through, write payload store, AW head register) was run on ``COVERAGE=0``
builds of the three configurations: every line of ``dv/tests/tests_gateway.list``,
``dv/tests/tests_controller.list`` and ``dv/tests/tests_smoke.list`` (``make
BUILD=... COVERAGE=0 build/.../test/<cfg>/<test>.<seed>.res`` for each line) passed. ``make
lint-top``, ``lint-format`` and ``make elab`` passed. The Gateway performance tests gave (seed
1, the seed of the list; in brackets the design with four candidates and no late bypass, then
the tree before the setup-timing restructuring of the front end): ``perf_hit_latency`` 7
cycles (7, 7), ``perf_hit_bw`` 3.993 (3.985, 3.993), ``perf_hit_under_miss`` 0.999 (0.927,
0.998), ``perf_atomic`` 2.000 (2.000, 2.000), ``perf_miss_bw`` 0.918 (0.985, 0.917),
``perf_miss_latency`` 115 (115, 115), ``perf_miss_bw_dirty`` 0.976 (0.978, 0.979),
``perf_prefetch`` 92.292% (92.292%, 92.292%), the three ``perf_maint`` figures unchanged.
Other seeds, run outside the lists with ``dv/scripts/run_test.sh`` on the Gateway builds:
``perf_hit_under_miss`` seeds 2 to 5 gave 0.984, 0.995, 0.982, 0.962 (four candidates: 0.985,
0.976, 0.997, 0.994; before the restructuring: 0.997, 0.988, 0.976, 0.962); ``perf_hit_bw``
seeds 2 to 4 gave 3.993, 3.990, 3.995 (four candidates: 3.995 each; before: 3.993, 3.990,
3.995); ``perf_miss_bw`` seeds 2 and 3 gave 0.946 and 0.902 (four candidates: 0.934 and
0.968) and ``perf_miss_bw_dirty`` 0.938 and 0.966 (four candidates: 0.940 and 0.970). The miss
bandwidth figures are lower than with four candidates on five of these six runs (seeds 1 to 3
of both tests); the cause has not been analysed. A build of this design with four candidates
(late bypass and eviction kept; a copy of the tree outside the repository, not a make
configuration) gave ``perf_miss_bw`` 0.987, 0.952, 0.905 and ``perf_miss_bw_dirty`` 0.977,
0.943, 0.957 on seeds 1 to 3: these figures move by several hundredths with small changes of
the front end's timing. Every figure is above its target.

Cause of the seed-1 drop with four candidates, counted in ``gateway/perf_hit_under_miss`` seed
1 with temporary counters in the reorder buffer (not in the repository): each of ports 1 to 3
received about 940 responses, of which about 300 matched no candidate; about 30 of those were
for a slot without an older unpicked slot of its ID on an idle output path, and each reached R
four cycles late (the storage path) while R had nothing else to send. R was idle with data in
the reorder buffer about 700 cycles per port in the whole run, most of them slots behind an
older slot of their ID. With four candidates and the late bypass (and the candidate eviction)
the figure was 0.972 (busy hit bandwidth 2.908 beats per cycle), R was idle with a slot
eligible, selected or in the generator 26 to 57 cycles per port, and at each response of the
kind above all four candidates held slots without older unpicked slots of their IDs while
about four more such slots waited: the remaining loss was the late bypass's cycle. Eight
candidates cover them.

The unit's checks are the top-level tests of ``make test``, written from the specification by
the verification side. With the AWLEN beat count of "WLAST check and recovery", every line of
``dv/tests/tests_controller.list`` and ``dv/tests/tests_smoke.list`` was run (``make
BUILD=... build/.../test/<cfg>/<test>.<seed>.res``): ``wlast`` passes in both configurations;
the tests that failed then (``exclusives``, ``selftest``, ``excl_race_id``, ``poison_spm``,
and ``poison_flip`` and ``poison_evict`` on the controller) were in
``dv/tests/known_failures.list`` with their reasons, none of them a write burst's beat count;
that list is empty now, and every line of the three lists passes (above).

A one-off sanity bench outside the repository (no make target reproduces it; a fixed-latency bank
model, one configuration of 16 KiB with eight ways and 64-bit ports) was run once on the front end described here
and showed: 32 of 40 four-line reads accepted with R held off, then all beats returned; a 256-beat
burst of one ID followed by a read of another ID, R held off, gave the second read the 17th slot; an
early and a late WLAST each answered SLVERR with the following burst written normally (that run
predates the AWLEN beat count: WLAST then ended the burst; the count rule of "WLAST check and
recovery" is exercised by the ``wlast`` test of the lists); two-beat Compares (INCR aligned, WRAP
from the midpoint) carried the first beat as ``amo_cmp`` and the second as the swap value, an INCR
two-beat Compare from the midpoint and a 32-byte Compare answered SLVERR; a big-endian AtomicLoad
ADD left with ``amo_be``; one poisoned word gave SLVERR on its beat only; a burst crossing from
scratchpad slot 0 into slot 1 (one scratchpad way) read slot 0 and answered DECERR on slot 1's
beats, and the write equivalent wrote slot 0 and answered DECERR. The atomic ALU was compared once,
outside the repository, with a byte-wise model of every operation, size, offset and endianness
(200,000 random cases, no difference). Neither bench is a substitute for the verification side's
tests.
