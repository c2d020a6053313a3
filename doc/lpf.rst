List prefetcher specification and microarchitecture
===================================================

This document specifies ``axl_lpf``, the list prefetcher. It records the sequence of demand
misses of one requester within an address window into a list in memory, and on a later pass
reads the list back and prefetches the recorded lines ahead of the demand, as "The IBM Blue Gene/Q
Compute chip" describes in its section "List prefetching": each miss is matched against the next
unmatched recorded address and the seven after it, so that misses that do not recur are skipped
without losing synchronization; prefetches run up to a programmed depth beyond the match; a pass
may record a new list that replaces the old one; software can pause, resume, save and restore an
engine. The unit serves irregular sequences (pointer chasing, graph and table codes, iterative
solvers) that the stream prefetcher (``pf.rst``) cannot follow. This document is the reference for
the unit's checks and reference model: every rule a test needs is stated here.

.. contents::
   :local:

Summary
-------

- ``NumEngines`` list engines (parameter, default ``Cfg.NumPorts``, one per subordinate port;
  1 to ``MaxEngines`` = 4), each bound by its configuration to one port, optionally to one
  partition, and to an address window of whole 4 KiB pages.
- An access belongs to engine ``e`` when it carries the list prefetch hint (``AxUSER[4:3]`` =
  ``2'b11``, below), comes from the bound port, has the bound partition (when the partition is
  bound) and its line lies in the window.
- Record: the engine's demand read misses (and, see "Record", its demand read hits on prefetched
  lines) become 24-bit entries, 21 to a list line, written to the list buffer in memory (DRAM or
  the scratchpad window) as full-line writes, which need no fill. The last line carries an
  end-of-list mark.
- Replay: the list is read ahead into the engine; every event of the engine is compared with the
  next unmatched entry and the seven after it; a match moves the match pointer past the matched
  entry and lets prefetches run up to ``depth`` entries beyond it.
- One crossbar requester for the whole unit, new (``AXL_SRC_LPF``), with write data.
- Prefetch budget: the engines' own (``PfSlots`` = 16 prefetches in flight per engine), not the
  stream prefetcher's line budget; the MSHR reserve rule of the stream prefetcher, with the
  unit's own per-bank counts.

Files and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``rtl/lpf/axl_lpf_pkg.sv``
     - constants of the list format and of the engine, the records of the unit's ports
       (configuration, command, status, bank event, PMU events)
   * - ``rtl/lpf/axl_lpf.sv``
     - top of the unit: the engines, the per-bank prefetch credits, the request arbiter and
       output register, response routing; interface assertions
   * - ``rtl/lpf/axl_lpf_evt.sv``
     - event intake of one engine: filter per bank, ordered event queue
   * - ``rtl/lpf/axl_lpf_engine.sv``
     - one engine: command and state, match stages, record, prefetch candidate, slots
   * - ``rtl/lpf/axl_lpf_rdbuf.sv``
     - list read-ahead of one engine: list line store (RAM), header check, unpacker, entry ring
   * - ``rtl/lpf/axl_lpf_wrbuf.sv``
     - record buffer of one engine: two list lines (RAM with byte enables), line close, end mark
   * - ``rtl/lpf/lpf.f``
     - file list (its own files; the package ``axl_pkg``, ``+incdir+rtl/include`` and the
       common cells come from the top-level list)

Parameters of ``axl_lpf``: ``Cfg`` (``axl_pkg::axl_cfg_t``, default ``CfgGateway``) and
``NumEngines`` (default ``Cfg.NumPorts``). Constants of ``axl_lpf_pkg``:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Constant
     - Value
     - Meaning
   * - ``MaxEngines``
     - 4
     - engines at most (``NumEngines`` 1 to 4; checked at elaboration)
   * - ``EntryW`` / ``EntryBytes``
     - 24 / 3
     - width of one list entry
   * - ``EntriesPerLine``
     - 21
     - entries in one 64-byte list line (bytes 0 to 62); byte 63 is the line header
   * - ``WinMaxPages``
     - 2^18
     - largest window: 2^18 pages of 4 KiB (1 GiB, 2^24 lines, what an entry can name)
   * - ``ListLenW``
     - 16
     - width of a list length in lines (1 to 65,535 lines)
   * - ``MatchWindow``
     - 8
     - entries compared with each event: the next unmatched one and the seven after it
   * - ``MaxDepth``
     - 16
     - largest prefetch depth, entries beyond the match pointer
   * - ``PfSlots``
     - 16
     - prefetches in flight per engine (the engine's budget)
   * - ``RingEntries``
     - 32
     - decoded entries held per engine for matching and issue
   * - ``ListRdLines``
     - 2
     - list lines read ahead per engine (in flight or held)
   * - ``ListWrLines``
     - 2
     - record buffer lines per engine (filling, or closed and waiting to be taken); a line's
       slot is free again once the unit takes its write, whose tag (0 or 1) stays busy until
       the answer
   * - ``QueueDepth`` (in ``axl_lpf_evt``)
     - 8 (four banks), 4 (one or two)
     - ordered event queue entries per engine

List format
-----------

A list buffer is ``len`` consecutive lines from the line-aligned byte address ``base``: list line
``n`` (``0 <= n < len``) is the 64-byte line at ``base + 64 n``.

.. list-table:: One list line
   :header-rows: 1
   :widths: 25 75

   * - Bytes
     - Content
   * - ``3 i`` to ``3 i + 2``, ``i = 0 .. 20``
     - entry ``i``, little-endian (byte ``3 i`` holds bits 7:0): the line address of the recorded
       access minus the window's first line, ``line - (win_lo << 6)``, where ``line`` is the byte
       address shifted right by 6 (34 bits) and ``win_lo`` the window's first page (28 bits)
   * - 63, bits 4:0
     - ``count``: valid entries of the line, 0 to 21 (entries ``0 .. count-1``)
   * - 63, bit 7
     - ``end``: this line is the last line of the list
   * - 63, bits 6:5
     - zero
   * - bytes of entries at and above ``count``
     - zero, as the recorder writes them; a reader ignores them

Rules of the recorder (what a checker compares against the model):

- Lines are written in order ``0, 1, 2, ...``; each line is written once per pass, as one
  full-line write, with all its entries and its header. Entries appear in the order in which the
  engine took its events (below, "Event order").
- A line is written when its 21st entry arrives (``count`` = 21), or when the pass is stopped
  or paused with entries in the line (``count`` below 21).
- Line ``len - 1`` always carries ``end``. Any other line carries ``end`` only when it is the line
  written at a stop. A stop with no entry in the open line writes an empty end line (``count`` 0,
  ``end`` set, every other byte zero) at the next line index, unless the list already holds
  ``len`` lines.
- A pause writes the open line (if it holds entries) without ``end`` (unless it is line
  ``len - 1``); recording after the resume starts a new line. So any line but the last may hold
  fewer than 21 entries.

Rules of the reader:

- A line with ``count`` above 21, or ``count`` 0 without ``end``, is a format error (the engine
  stops, "Errors"). Bits 6:5 of the header are not checked.
- The list ends after the ``count`` entries of the first line that carries ``end``, or after line
  ``len - 1`` if no line carries ``end``.

Binding and selection
---------------------

Prefetch hint
  ``AxUSER[4:3]`` = ``2'b11`` (``AXL_PF_RSVD`` of ``axl_pf_hint_e``, which the stream prefetcher
  treats as normal today) is the list hint, ``axl_lpf_pkg::LpfHint``. A requester marks the
  accesses of a code segment, or of pages, with it (or the port's ``PORT_USERn`` default does).
  At integration the stream prefetcher discards events with this hint, as it discards ``NONE``
  (see "Integration"); until then both prefetchers may act on such an access, and a prefetch of
  a line already present or in flight is answered without a fill.

Engine of an event
  A bank event (``axl_lpf_event_t``) belongs to engine ``e`` when all hold:

  - ``pf.kind`` is ``AXL_PFE_DEMAND_MISS``, ``AXL_PFE_INFLIGHT_HIT`` or ``AXL_PFE_PF_HIT``;
  - ``pf.pf_hint == LpfHint``;
  - ``src`` is a port (below ``NumPorts``) and equals ``cfg.port``;
  - ``cfg.part_en`` is clear, or ``pf.part == cfg.part``;
  - the page of the line (``pf.line[33:6]``) lies in ``[cfg.win_lo, cfg.win_hi]``;
  - the engine is in state ``RUN`` when the event is at stage E2 ("Event order and
    latencies"); an event at E2 in any other state is discarded. Events and commands are in
    order: an event strobed in the cycle of a command's ``cmd_valid_i`` or earlier is decided
    in the state before the command, a later one in the state after it (below, "Commands,
    states and save/restore").

  Several engines may take the same event (bound alike); each acts on its own copy.

Window
  ``win_lo`` and ``win_hi`` are page numbers (byte address bits 39:12), ``win_hi`` inclusive.
  Only accesses inside the window are recorded or matched, and every entry names a line inside
  it. A window with ``win_hi < win_lo`` or more than ``WinMaxPages`` pages is refused (below).

Record
------

In modes ``RECORD`` and ``REPLAY_RECORD`` every event of the engine with ``write == 0`` is
recorded as one entry, in event order: a demand read miss that allocated an MSHR
(``DEMAND_MISS``), a demand read that merged into an MSHR opened by a prefetch
(``INFLIGHT_HIT``) and the first demand read hit on a line filled by a prefetch (``PF_HIT``).
The last two are recorded because, without the prefetch that served them, they would have been
misses: a list recorded during a replay then holds the same sequence as one recorded without
prefetching. Events with ``write == 1`` are not recorded; they do take part in matching (see
"Replay").

- The recorded count ``rec_count`` (status) counts the entries recorded since the last START or
  RESTORE (saturating at 2^24 - 1).
- ``rec_line`` (status) is the index of the open list line (the next line to be written).
- Overflow: an entry that arrives when ``len`` lines have been written is not recorded; the
  engine sets ``rec_ovf`` and records nothing more in this pass (replay goes on). The list then
  holds exactly ``len`` lines, the last with ``end``.
- List writes: op ``AXL_OP_WRITE`` (``AXL_OP_SPM_WRITE`` for a buffer in the scratchpad window),
  all 64 byte strobes set, ``alloc = cfg.alloc``. A full-line write allocates without a fill
  (``alloc`` set) or goes around the cache to memory (``alloc`` clear); either way no refill.

Replay
------

In modes ``REPLAY`` and ``REPLAY_RECORD`` the engine reads the list buffer ``lbuf[sel]`` from
line ``play_line`` (0 at START) and entry ``play_slot`` of that line (0 at START).

Read-ahead
  Up to ``ListRdLines`` (2) list lines are in flight or held; a line is read when a line slot is
  free, in line order, until the end of the list. Entries are decoded in order into the entry
  ring (``RingEntries`` = 32), which holds the next unmatched entry and those after it. A line's
  entries enter the ring as space frees; the read of a new line does not wait for the ring.

Ready
  ``ready`` (status) is set, in a replay mode, once ``MatchWindow`` (8) entries are in the ring,
  or the whole list (its end) is in the ring when it is shorter; it stays set until START or
  RESTORE clears it.

Lines beyond the end
  The read-ahead stops at line ``len - 1`` or when an answer shows the end mark; a line read
  before the end line's answer arrived (at most one) is never decoded, and its errors are
  ignored. A line's errors count only when the unpacker reaches it, in list order. Software waits
  for it before it enters the code segment, as the reference stalls the core until the first
  recorded addresses are loaded.

Matching
  Each event of the engine (read or write, any of the three kinds) is compared with the entries
  at ring positions ``m`` to ``m + 7``, where ``m`` is the match pointer (the next unmatched
  entry), as far as entries are present. If some of them equal the event's entry value, the
  first (lowest position ``m + k``) is the match: the entries ``m .. m + k - 1`` are skipped
  (missed entries, not prefetched if not yet issued), and ``m`` moves to ``m + k + 1``. Without
  a match ``m`` stays. PMU: ``match`` or ``match_miss`` per event (replay modes only).

Prefetch
  The issue pointer ``i`` (``m <= i``) is the next entry to prefetch. After a match, ``i`` moves
  to ``m`` when it is behind it. The engine issues the entry at ``i`` and advances ``i`` while
  ``i - m < depth`` (``depth = min(cfg.depth, MaxDepth)``; 0 turns prefetching off), the entry is
  in the ring, a prefetch slot of the engine is free, and the credit rule holds for the entry's
  bank. Prefetching starts at START, before the first match: the first ``depth`` entries are
  issued as soon as they are loaded. An entry whose line is in the scratchpad window (by
  ``spm_base`` when the entry entered the ring) is skipped without a request (``i`` advances).
  Prefetch requests: op ``AXL_OP_PREFETCH``, ``addr = line << 6``, ``alloc = 1``, ``part`` =
  ``cfg.part`` when the partition is bound, else the partition of the engine's last matched
  event (0 before the first match after START or RESTORE), hint ``AXL_PF_NONE``, ``qos = 0``.

Useful and late
  A match on an entry that the engine had issued (``k < i - m`` before the match) is counted
  ``pf_useful`` when the event is ``PF_HIT`` and ``pf_late`` when it is ``INFLIGHT_HIT``. A
  prefetch answered with ``pf_drop`` is counted ``pf_dropped`` and not issued again (its slot and
  its bank credit free).

End of replay
  When ``m`` has passed the list's last entry, ``play_end`` (status) is set; further events count
  ``match_miss``. The pass itself ends only by STOP.

Re-record (``REPLAY_RECORD``)
  The engine replays ``lbuf[sel]`` and records into ``lbuf[!sel]``. At the end of the pass (STOP,
  without error) ``sel`` flips, so the next pass started with ``sel = status.sel`` replays the
  new list: the new list replaces the old one. In ``RECORD`` the engine records into
  ``lbuf[sel]``; in ``REPLAY`` it records nothing.

Credit rule (MSHR reserve)
  As in the stream prefetcher (``pf.rst``, "Credit rule"), with the unit's own counts: a
  prefetch goes to bank ``k`` only when ``out_q[k] < NumMshr - csr.pf_mshr_reserve`` (``out_q``:
  the unit's prefetches to bank ``k`` not yet answered, all engines together) and
  ``mshr_free_q[k] > csr.pf_mshr_reserve`` (the bank's free count, registered). List reads and
  writes are not throttled by it (they are few: one per 21 entries).

Commands, states and save/restore
---------------------------------

Each engine has a command strobe ``cmd_valid_i[e]`` with ``cmd_i[e]`` (``axl_lpf_cmd_t``), no
ready. The command and its configuration checks (which read ``cfg_i`` and ``csr_i.spm_base`` in
the cycle of ``cmd_valid_i``) are registered. The command then waits until every event of the
engine strobed up to that cycle has passed E2 (or was dropped at intake); in the first cycle
with none left, at the earliest the cycle after ``cmd_valid_i``, the engine takes or refuses
it, and the new state holds from the next cycle (``status_o``, registered, one cycle later).
A PAUSE or STOP that waits already holds the engine's new prefetches and list reads from the
cycle after ``cmd_valid_i`` (a request granted into the unit's output register before that is
still sent, when the crossbar takes it).
While a command waits, the intake lets only the earlier events through to E1, so no later
event is decided before it. Each event carries a one-bit command generation for this, and the
engine counts its events in flight per generation. A command ``LPF_CMD_NONE`` is ignored. A
command strobe while an earlier command still waits is refused (``REF_STATE``; the waiting one
is unaffected); commands written through the register port are far enough apart for this not
to happen (several APB cycles each). A refused command changes nothing but
``status.refused`` (the reason, below), which holds until the next command that is taken
(which clears it to ``REF_NONE``).

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Command
     - Taken in
     - Effect
   * - START
     - ``IDLE``, ``ERROR`` (in ``ERROR`` only once no request is in flight)
     - checks the configuration (below); ``mode``, ``sel`` from the command; ``play_line``,
       ``play_slot``, ``rec_line``, ``rec_count`` zero; clears ``ready``, ``play_end``,
       ``rec_ovf``, the error; state ``RUN``
   * - STOP
     - ``RUN``, ``PAUSED``, ``IDLE`` (no effect there)
     - stops taking events and issuing prefetches and list reads; in a record mode writes the
       open record line with ``end`` (or the empty end line, "List format"; nothing after an
       overflow or once ``len`` lines are written); state ``STOPPING`` until every
       request of the engine is answered, then ``IDLE``; in ``REPLAY_RECORD`` ``sel`` flips then
   * - PAUSE
     - ``RUN``
     - stops taking events and issuing prefetches and list reads; writes the open record line
       without ``end``; state ``PAUSING`` until every request of the engine is answered, then
       ``PAUSED``. The ring and the read-ahead lines are kept.
   * - RESUME
     - ``PAUSED``
     - state ``RUN``: continues from the kept ring and positions
   * - RESTORE
     - ``IDLE``, ``ERROR`` (as for START), ``PAUSED``
     - checks the configuration; sets ``mode``, ``sel``, ``play_line``, ``play_slot``,
       ``rec_line`` from the command, ``rec_count`` zero; drops the ring and the read-ahead
       lines; clears ``ready``, ``play_end``, ``rec_ovf`` and the error; state ``PAUSED``
       (a RESUME then reads the list from ``play_line``, skipping the first ``play_slot``
       entries of that line; with ``play_slot`` at or above the line's ``count`` the line gives
       no entry)

Save
  In ``PAUSED`` the status fields ``mode``, ``sel``, ``play_line``, ``play_slot`` (the position
  of the next unmatched entry) and ``rec_line`` are the engine's saved state; a RESTORE with
  them (to this engine or another bound alike) continues the pass where it paused. ``ready`` and
  ``rec_count`` are not part of the saved state.

Configuration checks (START and RESTORE), in this order of reporting
  ``REF_STATE`` (command not taken in this state); ``REF_MODE`` (mode ``2'b11``); ``REF_PORT``
  (``cfg.port >= NumPorts``); ``REF_WINDOW`` (``win_hi < win_lo`` or ``win_hi - win_lo >=
  WinMaxPages``); ``REF_LEN`` (``len`` zero of a buffer the mode uses: ``lbuf[sel]`` for record
  and replay, ``lbuf[!sel]`` for ``REPLAY_RECORD``'s record; or, for RESTORE, ``play_line`` at
  or beyond the replayed buffer's ``len`` or ``rec_line`` beyond the recorded buffer's);
  ``REF_ALIGN`` (``base[5:0]`` not
  zero of a used buffer); ``REF_SPAN`` (a used buffer whose first and last lines are not both
  inside or both outside the scratchpad window, or whose last line is beyond the 40-bit map).
  The register block refuses the same programming at its register write (register document) so
  that these are a second guard; a refused START leaves the engine in its state.

Register changes
  ``cfg_i`` is read continuously; software changes it only in ``IDLE``, ``ERROR`` or ``PAUSED``
  (the binding and depth may also change in ``RUN``: they act from the cycle after; a change of
  a buffer or the window in ``RUN`` or ``PAUSED`` is undefined for the list positions).

Errors
------

A list read answered with ``resp`` other than OKAY (``ERR_RD_RESP``), a list read with any
``poison`` bit set (``ERR_RD_POISON``), a list write answered other than OKAY
(``ERR_WR_RESP``), a list line with a bad header (``ERR_FORMAT``), or a list access in the
scratchpad window whose slot is at or beyond the scratchpad ways (``ERR_SPM_SLOT``: not sent; the
front end would answer DECERR), stops the engine: it takes no more events, issues nothing new,
writes no end mark, drops closed record lines not yet sent, and enters ``ERROR`` at once with
``err`` (the kind, first error only) and ``err_line`` (line address of the list line); its
requests in flight are still answered (``busy`` until then). Demand accesses are not
affected: the list accesses are the engine's own requests. A list read with an error is not
decoded. ``status.err != ERR_NONE`` is the engine's error flag (the register block raises the
error interrupt with it, at integration).

Event order and latencies
-------------------------

Event order
  Each engine takes at most one event per cycle, in strobe order: events of one cycle in bank
  index order, after every event of earlier cycles. The events of a cycle enter the engine's
  ordered queue together (up to ``NumBanks`` per cycle); those that find no free position are
  dropped (PMU ``evt_drop``), the lower banks' first. The queue fills only when the engine
  stalls (a record line cannot be written, below) or when more than one bank sends events every
  cycle for a while.

Pipeline of an event
  - cycle 0: ``evt_valid_i[k]``;
  - F (end of cycle 0): the filter result and the entry value (``line - (win_lo << 6)``) are
    registered per engine and bank; the queue takes it in cycle 1;
  - A (cycle 1): the queue head, or with the queue empty the cycle's first event, into the E1
    register (the cycle's other events enter the queue);
  - E1 (cycle 2): the event's entry value is compared with every ring entry (the ring as written
    in this cycle), registered;
  - E2 (cycle 3): the window of 8 from ``m``, first match, pointer update at the clock edge; the
    entry is written into the record buffer; PMU strobes of the event in this cycle.

  An event therefore moves ``m`` at the end of cycle 3. A prefetch made possible by it is on
  ``req_valid_o`` at cycle 5 when the issue pointer did not move (cycle 4: arbiter into the
  output register), at cycle 6 when the match moved it (cycle 4: candidate register reloaded
  from ``i``; cycle 5: arbiter into the output register), later when other requests go first.

Stalls
  E2 holds its event when it must record an entry and neither record line is free (both are
  waiting to be written); E1 and the arbiter hold behind it.

Issue rate
  The unit sends at most one request per cycle (all engines). An engine issues at most one
  prefetch every other cycle (the candidate register is reloaded after each issue). Within an
  engine a list write goes first, then a list read, then a prefetch; among engines a round-robin
  arbiter over those with a request.

Ordering
  All requests of the unit use one crossbar requester, so requests to one bank keep their order
  (architecture, "Ordering and completion"): a list line written in a pass and read in the next
  is read after its write. STOP and PAUSE complete (``IDLE``, ``PAUSED``) only after every list
  write of the engine is acknowledged, so software may read the list then.

Interface
---------

All records are in ``axl_lpf_pkg`` unless marked ``axl_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - clock; asynchronous reset, active low
   * - ``cfg_i[NumEngines]`` (``axl_lpf_cfg_t``)
     - in
     - per engine: ``port``, ``part_en``, ``part``, ``win_lo``, ``win_hi``, ``lbuf[2]``
       (``base``, ``len``), ``depth``, ``alloc``, ``prot``
   * - ``cmd_valid_i[NumEngines]``, ``cmd_i[NumEngines]`` (``axl_lpf_cmd_t``)
     - in
     - command strobe, no ready (``op``, ``mode``, ``sel``, ``play_line``, ``play_slot``,
       ``rec_line``)
   * - ``status_o[NumEngines]`` (``axl_lpf_status_t``)
     - out
     - from flops: ``state``, ``mode``, ``sel``, ``busy``, ``ready``, ``play_end``, ``rec_ovf``,
       ``play_line``, ``play_slot``, ``rec_line``, ``rec_count``, ``refused``, ``err``,
       ``err_line``
   * - ``csr_i`` (``axl_pkg::axl_csr_t``)
     - in
     - ``hash_mask`` (bank of a prefetch, for the credits), ``spm_base`` (scratchpad window),
       ``pf_mshr_reserve``; other fields not read
   * - ``spm_way_i[NumWays]``, ``spm_num_ways_i``
     - in
     - the scratchpad slot table (way of slot ``k``, number of scratchpad ways), as the front
       end's ``axl_fe_spm_map`` computes it from ``SPM_WAYS``; at integration one instance of
       that cell at the top level drives it
   * - ``evt_valid_i[NumBanks]``, ``evt_i[NumBanks]`` (``axl_lpf_event_t``)
     - in
     - the bank's event strobe, no backpressure
   * - ``mshr_free_i[NumBanks]``
     - in
     - free MSHR count of each bank (as for the stream prefetcher)
   * - ``req_valid_o``, ``req_ready_i``, ``req_o`` (``axl_pkg::axl_req_t``)
     - out, in, out
     - one request per cycle, from the output register: ``src = AXL_SRC_LPF``, ``tag`` below;
       valid/ready: a valid request stays with a stable payload until taken
   * - ``rsp_valid_i``, ``rsp_ready_o``, ``rsp_i`` (``axl_pkg::axl_rsp_t``)
     - in, out, in
     - the bank's answer to every request; ``rsp_ready_o`` is always high (every answer has a
       slot waiting); ``src``, ``tag``, ``op``, ``resp``, ``rdata``, ``poison``, ``pf_drop`` used
   * - ``pmu_o[NumEngines]`` (``axl_lpf_pmu_t``)
     - out
     - one-cycle strobes: ``pf_issued``, ``pf_useful``, ``pf_late``, ``pf_dropped``, ``match``,
       ``match_miss``, ``rec``, ``list_rd``, ``list_wr``, ``evt_drop``

Request fields
  ``tag = {engine[1:0], idx[3:0]}``: ``idx`` is the prefetch slot (PREFETCH), the read-ahead
  line slot (READ, SPM_READ; 0 or 1) or the list write tag (WRITE, SPM_WRITE; 0 or 1, used in
  turn: two list writes in flight per engine at most); the response's ``op`` tells them
  apart. List accesses: ``addr = lbuf.base + 64 n``, ``part = cfg.part`` (0 when not bound),
  hint ``AXL_PF_NONE``, ``qos = 0``, ``prot = cfg.prot``, ``alloc = cfg.alloc``,
  ``need_words = 0`` (whole line); in the scratchpad window ``op`` is
  SPM_READ or SPM_WRITE with ``bank_valid = 1``, ``bank`` and ``way`` decoded as the front end
  does (architecture, "Scratchpad window"); otherwise ``bank_valid = 0`` (the crossbar hashes).
  Every other field is zero; ``wstrb`` is all ones and ``wdata`` the line for a write.

Bank event record ``axl_lpf_event_t``
  ``{pf, src, write}``: ``pf`` is the stream prefetcher's ``axl_pkg::axl_pf_event_t`` unchanged
  (kind, line, part, hint), so that one event register in the bank serves both units; ``src`` is
  the requester of the demand access and ``write`` is set for a write or atomic. The stream
  prefetcher's record alone does not name the port, which the binding needs, nor tell a read
  from a write, which the record rule needs.

Status, PMU and budget figures
------------------------------

- ``busy``: the engine has a request in flight; or (outside ``ERROR``) a closed record line or
  a close waiting to be sent; or, in ``RUN``, work it may still do without a new event: an entry
  within the depth at the issue pointer (to prefetch or to skip, whatever holds it: slot, credit,
  candidate register), a list read it may send, entries of an answered list line still moving
  into the ring. ``busy`` clear in ``RUN`` means the engine waits for events only.
- PMU strobes are per engine; ``pf_issued`` on the handshake of a prefetch, ``list_rd`` and
  ``list_wr`` on the handshake of a list read or write; the others in the cycle the engine
  decides them (E2 for ``match``, ``match_miss``, ``pf_useful``, ``pf_late``, ``rec``; the
  response cycle for ``pf_dropped``; the queue push cycle (cycle 1) for ``evt_drop``).
- List traffic per pass: one line per 21 recorded entries (4.8% of one line per demand miss),
  and the same for replay; 9.5% for a ``REPLAY_RECORD`` pass, within the 10% of the target
  (task targets); none toward memory with the list in the scratchpad window.

Reset
-----

Reset puts every engine in ``IDLE`` with ``sel = 0``, every count, pointer, flag, slot and
credit at zero, ``refused = REF_NONE``, ``err = ERR_NONE``, ``err_line`` zero: the whole
status reads zero after reset. A reset under traffic loses the list
position; a list line being written may or may not be in memory. Datapath storage (ring entries,
line store, record buffer) is written under enables and not reset.

Assertions
----------

Per module, with the macros of ``axl_assert.svh``:

- ``axl_lpf``: request handshake stability, request operation legal, answers only of
  ``AXL_SRC_LPF`` and of an existing engine, ``rsp_ready_o`` high, prefetch load only under the
  credit rule, a prefetch answer only for a bank with one outstanding, per-bank counts never
  above ``NumMshr``, arbiter grant one-hot, known valid; parameter checks (configuration,
  ``NumEngines``, tag layout).
- ``axl_lpf_evt``: queue count bounded, drop only with the queue full, one bypass candidate, no
  pop together with a bypass, output handshake stability, known outputs; the entry width covers
  the largest window and the queue one cycle's events.
- ``axl_lpf_engine``: ring count bounded and equal to the valid positions, issue pointer within
  the ring, a grant only of an offer, a prefetch only into a free slot, under the credit rule,
  within ``MaxDepth`` and never of an entry in the scratchpad window, a prefetch answer only for
  a busy slot, a match inside the entries present, legal state, at most one command taken per
  cycle; ring size and slot count checked at elaboration.
- ``axl_lpf_rdbuf``: an answer only for an issued slot, a grant only of an offer, no slot reused
  before it is unpacked, entry index below 21, push handshake stability.
- ``axl_lpf_wrbuf``: entry index below 21, never an entry and a close together, a grant only of
  an offer, an answer only for a written slot, a line closed only into a free slot, the line
  index within the list, entry handshake stability.

Storage and timing
------------------

- The entry ring (32 entries of 48 bits per engine) is flops: every entry is compared with each
  event in one cycle. The line store (two lines) and the record buffer (two lines, byte enables)
  are behind ``axl_ram_2p`` and ``axl_ram_2p_be``; at 1,024 bits each they stay flops on ASAP7
  (below the wrappers' ``FlopMaxBits``).
- Longest paths by inspection (not synthesized): E1, the ring write bypass and 32 compares of
  24 bits into the match vector; E2, eight 32-to-1 selects of the match vector, an 8-input
  priority encoder, the pointer adds and the pop decode; the push into the ring, an 18-bit add
  of the window base and the bank hash; the engine's offer, the 34-bit add of the prefetch line,
  the request select and the unit's round-robin arbiter into the output register.

Integration
-----------

What the rest of the design must change to connect the unit (not done in this document's
branch):

- ``axl_pkg``: ``AXL_SRC_LPF = 3'd6`` in ``axl_src_e`` (``axl_lpf_pkg`` holds the value
  until then), ``NumAuxSrc = 3``; the hint ``AXL_PF_RSVD`` renamed to the list hint.
- Crossbar: a further requester at index ``NumPorts + 2`` for ``AXL_SRC_LPF``, with a write data
  slot per bank (it sends WRITE and SPM_WRITE with a full line), weight 1; responses routed to
  it by ``src``.
- Banks: answer READ, WRITE, SPM_READ, SPM_WRITE and PREFETCH of ``AXL_SRC_LPF`` as those of a
  port and of the stream prefetcher; mark lines filled by its prefetches as prefetched (so that
  ``PF_HIT`` and ``INFLIGHT_HIT`` follow); drive the event as ``axl_lpf_event_t`` (the request's
  ``src`` and a write flag added to the existing event register); ``mshr_free_o`` also to the
  unit.
- Stream prefetcher: discard events with the list hint at intake.
- Register block and SystemRDL: per engine the configuration fields, a command register, the
  status fields and the save fields, the refusal of bad programming at the write (length zero,
  unaligned base, window outside the map, buffer across the scratchpad window edge), the PMU
  events into the counters' event selection, the error flag into the error interrupt.
- Top level: the unit, one ``axl_fe_spm_map`` for its slot table, the wiring above.

Known limitations
-----------------

- Synchronization is only as wide as the match window: when the demand runs more than seven
  entries past the match pointer (software enters the segment before ``ready``, or more than
  seven recorded misses in a row do not recur), no later event matches and the engine prefetches
  nothing more in the pass (``match_miss`` on every event). There is no resynchronization
  search beyond the window.
- An event that finds the intake queue full is lost (``evt_drop``); it is neither recorded nor
  matched.
- An engine issues at most one prefetch every other cycle (candidate register reload).
- The read-ahead may read one list line past the end mark (never decoded, its errors ignored).
- The scratchpad flag of an entry is taken when the entry enters the ring; a change of
  ``SPM_BASE`` during a pass applies to later entries only.
- The unit is not connected at the top level (section "Integration"); the task's coverage,
  accuracy and traffic targets are top-level figures on Gateway and have not been measured.
- Timing at 500 MHz is not measured (no synthesis of the unit has been run).
- Depth: a chase that visits a resident line every ``T`` cycles needs about ``L / T`` lines in
  flight ahead of the match, ``L`` the prefetch latency (about 160 cycles at a 100-cycle
  memory, as for the stream prefetcher): about 13 at ``T`` = 12, close to ``MaxDepth`` = 16.
  The unit bench's chase at depth 8 finds 65% of its visits resident ("What was run"); whether
  the task's 90% coverage is reached at depth 16 on Gateway is not measured.

What was run
------------

- ``make lint-units`` target ``build/<b>/lint/unit/axl_lpf.ok`` (Verilator ``-Wall`` and slang
  ``-Weverything``, Gateway, ``NumEngines`` = 4): clean. The same two tools on the unit under a
  wrapper with ``CfgController`` and ``CfgSmoke`` (outside the repository): no message on
  ``rtl/lpf``. ``make elab-units`` target ``build/<b>/elab/unit/axl_lpf/ok`` (Yosys and slang):
  clean. Verible format and line-length checks on
  ``rtl/lpf``: clean.
- The unit bench and reference model (``dv/unit/lpf``, ``dv/model/axl_ref_lpf*.svh``) are
  written separately from this document and are not in this branch. Run against this RTL
  (Verilator 5.052, C++ at ``-O0``, the bench's runs ``unit/tb_axl_lpf_<cfg>.<seed>`` through
  ``dv/scripts/run_test.sh`` as ``make test`` runs them): Controller seeds 1 and 2, the
  smoke point seed 1 and Gateway seed 1 passed (Controller seed 1: 10,947 checks; Gateway
  seed 1: 209,298 checks, 250 s). Gateway seed 2 was not run.
- Unit-level figures printed by that bench (``PERF lpf_unit_coverage``: visits whose line was
  resident when visited, against the bench's 100-cycle memory and 10-cycle hits; no target of
  their own, the task's targets are top-level), Gateway seed 1: chase of 20,480 lines at depth
  8, 65.2% on the replay-record pass and 65.3% on the replay of the new list, 60.0% with one
  recorded miss in eight absent; two engines at once, 67.1% and 77.5% (depths 6 and 10); pause,
  resume, save and restore, 100.0%. Controller (four MSHRs, one bank), chase passes, 21.6% to
  30.4%: its prefetch credits (three per bank at a reserve of one) bound the lines in flight.
- Nothing has been synthesized; no figure of this document is measured otherwise.
