Maintenance engine microarchitecture
====================================

This document describes ``axl_maint``, the maintenance engine. It takes clean, invalidate and
clean-and-invalidate commands from the register block (by range, by set and way, by way mask,
by partition, of the whole cache) and barrier commands, turns each into line requests and
barrier requests (``AXL_OP_SYNC``) to the banks through the crossbar, and reports each completed
command with a one-cycle ``done_o`` pulse and its completion status ``status_o``
(``axl_mnt_status_t``), which the register block turns into ``IRQ_STATUS.MNT_DONE``,
``DONE_COUNT`` and the command status. Its ports are
those of the architecture specification, section "Unit boundaries", entry "Maintenance engine";
the command record and the register sequence are in the registers document, sections "Register
map" (``MNT_*``) and "Software sequences"; what a bank does with each request is in the bank
document.

.. contents::
   :local:

Files and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``rtl/maint/axl_maint_pkg.sv``
     - private constants (credits, contexts) and records (queued command, issued request)
   * - ``rtl/maint/axl_maint.sv``
     - the whole engine: command queue, walker, credit slots, contexts, output register
   * - ``rtl/maint/maint.f``
     - file list (names only its own files; the package ``axl_pkg``, ``+incdir+rtl/include``
       and the common cells come from the top-level list)

Parameter ``Cfg`` (``axl_pkg::axl_cfg_t``, default ``axl_pkg::CfgGateway``). Common cells used:
``axl_fifo`` (command queue), ``axl_prio_enc`` (free credit slot), ``axl_spill_reg`` (output
register).

.. list-table:: Constants
   :header-rows: 1
   :widths: 30 15 55

   * - Name
     - Value
     - Meaning
   * - ``axl_pkg::MaintQueueDepth``
     - 4
     - commands waiting in the queue
   * - ``MntBankCredits``
     - 16
     - requests outstanding at once to one bank (credit slots per bank)
   * - credits in all
     - ``16 * NumBanks``
     - 64 on Gateway, 16 on Controller, 32 on the smoke point
   * - ``MntCtxs``
     - 4
     - commands tracked at once: the one being walked and those still awaiting responses
   * - request tag
     - 6 bits
     - ``{bank[1:0], credit slot[3:0]}`` (bank bits above the configuration's are zero); the
       context of each slot is held in the engine

.. list-table:: Walk geometry per configuration
   :header-rows: 1

   * - Quantity
     - Gateway
     - Controller
     - Smoke point
   * - Banks, bank bits ``b``
     - 4, 2
     - 1, 0
     - 2, 1
   * - Sets per bank, set bits ``s``
     - 256, 8
     - 64, 6
     - 64, 6
   * - Ways, way bits ``w``
     - 16, 4
     - 4, 2
     - 8, 3
   * - Requests of a partition or whole-cache command (lines of the cache)
     - 16,384
     - 256
     - 1,024
   * - Walk index width ``b + s + w``
     - 14
     - 8
     - 10
   * - Largest range walked by line (lines); a larger range is a filtered walk of the cache
     - 16,384 (1 MiB)
     - 256 (16 KiB)
     - 1,024 (64 KiB)

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock; asynchronous active-low reset
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i`` (``axl_mnt_cmd_t``)
     - in, out, in
     - command from the register block; ``cmd_ready_o`` is high while the queue has room and
       comes from a flop
   * - ``done_o``
     - out
     - one-cycle pulse per completed command, in command order
   * - ``status_o`` (``axl_mnt_status_t``)
     - out
     - valid with ``done_o``: ``resp`` is OKAY, or the first response other than OKAY that a
       bank returned to a request of that command (a clean whose write-back was answered SLVERR
       or DECERR, a SYNC whose earlier write-backs were); zero between pulses
   * - ``busy_o``
     - out
     - a command is queued, being walked or awaiting responses (see "Status")
   * - ``mnt_range_o`` (``axl_mnt_range_t``)
     - out
     - the range of the filtered walk being issued or last issued (``line_lo``, ``line_hi``,
       inclusive line addresses), from flops, to every bank's ``mnt_range_i``; see "Large
       ranges" for when it changes. Zero after reset
   * - ``req_valid_o``, ``req_ready_i``, ``req_o`` (``axl_req_t``)
     - out, in, out
     - requests; requester ``NumPorts + 1`` of the crossbar. ``req_valid_o`` and ``req_o``
       come from flops and do not depend on ``req_ready_i``
   * - ``rsp_valid_i``, ``rsp_ready_o``, ``rsp_i`` (``axl_rsp_t``)
     - in, out, in
     - responses; ``rsp_ready_o`` is always high, since every response has a credit slot
       waiting for it. ``rsp_i.tag`` and ``rsp_i.resp`` are used (the bank also logs the
       error in its error record)

Requests
--------

Every request has ``src = AXL_SRC_MAINT``, ``tag`` from the credit slots, ``qos = 0``,
``alloc = 0``, ``pf_hint = AXL_PF_NONE`` and zero write data, strobes and atomic fields;
``range_match`` is 1 only on the line requests of a filtered range walk. The
command operation maps to the bank operation: clean to ``AXL_OP_CLEAN``, invalidate to
``AXL_OP_INVAL``, clean and invalidate to ``AXL_OP_CLEAN_INVAL``.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Scope
     - Requests
     - Fields
   * - by range, ``line_hi - line_lo + 1`` at most the lines of the cache
     - one per line from ``line_lo`` to ``line_hi`` inclusive, ascending
     - ``addr = {line, 6'b0}``; ``setway = 0``, ``bank_valid = 0``: the crossbar hashes the
       address to its bank, and the bank looks the line up by tag
   * - by range, more lines than the cache (filtered walk)
     - one per (bank, set, way), as whole cache
     - as whole cache, with ``range_match = 1``: the bank acts only on a valid line whose line
       address lies in ``[line_lo, line_hi]`` of ``mnt_range_o`` (see "Large ranges")
   * - by set and way
     - one
     - ``setway = 1``, ``bank_valid = 1``, ``bank``, ``way``; the set index in
       ``addr[6+b+s-1:6+b]``, where the bank reads the set of an address, with the bank index
       below it in ``addr[6+b-1:6]`` and zero elsewhere
   * - by partition
     - one per (bank, set, way)
     - as by set and way, with ``part_match = 1`` and ``part`` = the command's partition: the
       bank acts only on a valid line whose partition field equals it
   * - whole cache
     - one per (bank, set, way)
     - as by set and way, ``part_match = 0``, ``part = 0``
   * - by way mask
     - one per (bank, set, way) for the ways set in ``way_mask`` (ways at or above
       ``NumWays`` ignored); none when no such way is set
     - as whole cache
   * - barrier (``AXL_MNT_SYNC``)
     - one ``AXL_OP_SYNC`` per bank, no line request
     - ``op = AXL_OP_SYNC``, ``bank_valid = 1``, ``bank`` = the bank, ``setway = 0``,
       ``addr = 0``

Barrier at the end of a command: every command with line requests (range, set and way, way
mask, partition and whole cache) ends with one ``AXL_OP_SYNC`` to every bank, issued after every
line request of the command has been answered. A bank answers its SYNC once every write-back it accepted before
the SYNC has been acknowledged by memory, so the command completes only after every write-back
that its line requests caused, and every write-back that the banks had accepted before them
(dirty victims of live traffic included), is in memory. The engine waits for the line answers
before it sends the SYNCs because a bank orders requests by line only: a line request replayed
in the bank could otherwise be performed after the SYNC of its bank. A line answer means the
bank has performed the request (its write-back, if any, is accepted), so a SYNC sent after it
covers that write-back whether the bank answers a clean before or after its write-back is
acknowledged. An ``AXL_MNT_SYNC`` command is the barrier alone. A set/way command needs the
barrier as much as a walk: its request names a (set, way), not a line, so the bank cannot match
it against the write-backs of a line in flight, and a clean by set and way of a line that an
older clean or eviction pushed would otherwise complete before that write-back's B. A clean or
clean-and-invalidate by address waits for those write-backs in the bank itself (bank document,
S3 action MAINT), so a command by range completes after them even without its barrier.

Walk order of the partition, way-mask and whole-cache scopes: the walk index ``{way, set, bank}``
counts the set and bank bits from zero to all ones within a way, then moves to the next way set
in the command's way mask (all ways for partition and whole cache), so the bank changes
fastest, then the set, then the way, and a way outside the mask costs no cycle. Consecutive requests
to one bank therefore name different sets: a request that changes a tag is a set hazard for the next
three operations of its set in the bank (bank document, "Request window, hazards and replay"), and
walking the ways of one set back to back would have squashed and replayed every request, and the
live requests behind it. A set/way command is a walk of one index, built from its bank, set and way
at the queue input.

Microarchitecture
-----------------

Command queue
  An ``axl_fifo`` of ``MaintQueueDepth`` = 4 entries (no fall-through). At its input each
  command is converted into its walk: operation, ``setway`` (every scope but a range walked by
  line), ``part_match`` and ``part``, ``filter`` (a range of more lines than the cache), the
  first and last position (line addresses for a range walked by line, the range bounds for a
  filtered walk, walk indices otherwise) and an ``empty`` flag for a range whose end is below
  its start. The register block rejects such a range; the engine completes it without a request
  rather than walking around the address space. The walk of a range is chosen by
  ``line_hi - line_lo``: zero in the bits above the walk index (``b + s + w`` bits), that is at
  most ``NumLines - 1``, is a walk by line, anything larger a filtered walk (a 34-bit subtract
  and an OR of its upper bits, no divide). The conversion, including the 34-bit range compare
  and subtract, works on the register block's command flops, so the walker loads a command with
  at most a two-way select.

Walker
  When no command is being walked, the queue holds one and the next context is free, the walker
  pops the head and loads its position, last position, way mask and request fields (``start``);
  a filtered walk loads position zero and last position ``NumLines - 1`` (every way) and copies
  its bounds into the range register.
  It then issues one request per cycle while the request's bank has a credit slot free and the
  output register has room. The position is one 34-bit counter for every scope; for a walk of
  the cache its low ``b + s`` bits count sets and banks and, when they wrap, the way field jumps
  to the next way set in the way mask above the current one (a priority encoder over the mask
  bits above the way, no loop). The first position is the lowest way of the mask with set and
  bank zero, the last one the highest way of the mask with set and bank all ones; the last
  request is found by an equality compare of the position with the last position. No divide or
  modulo: the bank, set and way of a walk index are bit fields of the counter.

Barrier phase
  A request at the last position of a command with a barrier (range, set and way, way mask,
  partition, whole cache) moves the walker to its barrier phase; an ``AXL_MNT_SYNC`` command starts in it. The
  walker waits until the context's count of outstanding requests is zero, then issues one
  ``AXL_OP_SYNC`` per bank, bank 0 first, one per cycle under the same credit and output rules.
  After the last SYNC the context is marked walked,
  and the walker may start the next command in the following cycle while the answers of the
  walked one are still outstanding. An empty range or an empty way mask issues no line
  request and goes straight to its barrier.

Range register
  ``mnt_range_o`` is a 68-bit register (two line addresses), reset to zero and loaded only by
  the start of a filtered walk. It is not part of the output register: the request of a
  filtered walk carries only the ``range_match`` bit, and the banks read the range from their
  copy of ``mnt_range_o``. "Large ranges" gives the rule that keeps the value stable for every
  request that reads it.

Credits and tags
  Sixteen credit slots per bank (``16 * NumBanks`` in all): per bank a free-slot vector, a
  priority encoder that picks its lowest free slot, and a count of free slots. A request takes a
  slot of its bank and a response returns it. The bank of a set/way, way-mask, partition,
  whole-cache or SYNC request is a field of the request; the bank of a range request is the
  crossbar's hash of its line (``axl_pkg::bank_hash`` with ``csr_i.hash_mask``), computed in the
  walker from the position register. The tag of a request is ``{bank, slot}``; the context of
  every slot is written at issue into a small table (``16 * NumBanks`` entries of two bits) and
  read with the response. Per bank, sixteen requests outstanding cover the round trip of about
  ten cycles plus the ``NumWb`` (at most eight) cleans whose write-backs are in flight (see
  "Dirty lines" below), so credits per bank never limit the write-back rate of a bank, and a
  bank that stalls holds only its own sixteen: the walker waits (in order) when the next
  request's bank has no slot.

Contexts and completion
  Four contexts, used in order as a ring: a valid bit, a walked bit, a count of outstanding
  requests (0 to ``16 * NumBanks``) and a status (``axl_resp_e``) each. An issue increments the
  count of the context being walked; a response decrements the count of the context of its slot
  and, when the context's status is still OKAY and the response's ``resp`` is not, records that
  ``resp`` (the first error of the command). The oldest context completes when it is walked and
  its count is zero; it is then freed, and ``done_o`` pulses in the next cycle with ``status_o``
  = its status. The completion rule is therefore: every request of the command (its SYNCs
  included) has been issued and every one of them has been answered by its bank. Commands
  complete in the order they were queued, at most one per cycle, even when a later command's
  responses all arrive first.

Output register
  An ``axl_spill_reg`` holds the fields that vary (operation, ``setway``, ``sync``,
  ``part_match``, ``range_match``, ``part``, SYNC bank, position, tag: 53 bits per entry); ``req_o`` is built from
  them by wiring and a two-way select of the address bits. It sustains one request per cycle and
  keeps ``req_ready_i`` out of the engine's logic.

Status
  ``busy_o`` is the OR of "queue not empty", "a context is valid" and the ``done_o`` flop: all
  flops. It is high from the cycle after a command is taken until the cycle of that command's
  ``done_o`` pulse, and stays high while another command is queued or running, as the register
  block expects (registers document, "Core-domain interface"); the register block covers the
  cycle of the hand-over itself.

Latency
  A command taken in cycle ``t`` is in the queue output in ``t+1``, loaded by the walker at the
  end of ``t+1``, issues its first request in ``t+2`` and has it on ``req_valid_o`` in ``t+3``.
  Between two commands the walker spends one cycle loading. Responses are registered on
  arrival; ``done_o`` pulses three cycles after the cycle in which the last response arrives.
  A command with a barrier adds the drain of its line answers and one SYNC round trip (the
  bank answers a SYNC once its earlier write-backs are acknowledged).

What "done" guarantees
----------------------

When ``done_o`` pulses for a command, every request of the command has been performed by its
bank, which means, for every line in the command's scope that was valid in the cache when its
request passed the bank's decision stage:

- clean: if it was dirty, its data has been written to memory (the memory side returned the
  write's B response) and the line is marked clean; it stays valid;
- invalidate: the line is invalid, its data dropped without write-back;
- clean and invalidate: if it was dirty, its data has been written to memory; the line is
  invalid.

A line with a miss outstanding in the bank (an MSHR holds it or has reserved its way) is handled
by the bank after its install, so such a line is covered too.

For a walk of the cache (partition, way mask, whole cache, and a range walked with the filter)
"its request" is the request of the (bank, set, way) that holds the line when the walk visits it.
A line in scope that leaves the cache before the walk visits its way is a write-back of a dirty
victim (or nothing, for a clean line); the barrier at the end of the command covers that
write-back, so after a clean its data is in memory as well. For a filtered range walk the
result is therefore the same as for the walk by line of the same range, except for lines
allocated while the command runs (see "Ordering against live traffic").

The bank answers a maintenance request that pushed a line only when the memory-side manager
acknowledges that write-back, which it does after the write's B response (bank document, S3
action MAINT and "Write-back buffer"). The engine counts a request as done at its response, so
``done_o`` follows the B response of every write-back of the command: a consumer that reads
DRAM around the cache, or software that changes DRAM behind the cache after an invalidation,
sees the cleaned data in DRAM once ``DONE_COUNT`` has advanced. A write-back answered with an
error still completes the request (the bank answers OKAY and logs ``AXL_ERR_MEM_WRITE``).

Ordering against live traffic
-----------------------------

- The engine is one more requester of the crossbar, with weight 1 per arbitration round and QoS
  0 in every bank arbiter: it gets at least one grant per round in each bank whatever the other
  requesters do, and live requests keep their own shares. It holds no lock on any line and
  never blocks a requester directly.
- A bank performs requests to one line in arrival order, from every requester (architecture
  specification, section "Ordering and completion"). A write whose B response software has
  seen before it writes ``MNT_CMD.GO`` has been ordered in its bank (merge buffer, data array,
  MSHR pending data or write-back buffer) before the command exists, so a clean of that line
  writes its data back and an invalidate drops it.
- Writes to lines in the scope that are issued while the command runs are ordered against the
  line's maintenance request by arrival at the bank; either order may happen. A line written
  after its request was performed may be dirty again when ``done_o`` pulses, and a clean range
  overlapping live writes guarantees nothing about the data of those writes beyond the per-line
  order.
- Lines allocated into a (set, way) after the walk has passed it, or into the range after its
  line's request, are not covered by the command. A filtered range walk follows the rule of a
  walk of the cache: a line of the range allocated while it runs is covered only if its way is
  visited after the allocation.
- A filtered range request on a way reserved by an MSHR waits for the install of the set, as
  every set/way request does, whether the line in flight lies in the range or not.
- The scratchpad drain (registers document, "Field notes", "Scratchpad drain (hardware)") is a
  clean and invalidate by way mask that the register block issues after software has removed
  the ways from every partition mask and the partition drain (``DRAIN_BUSY``) has completed: no
  line can then be allocated into the ways being moved, so the command, once completed, leaves
  them empty.
- Cost to live traffic: the engine adds one request per cycle at most, spread over the banks by
  the walk order. A clean of a dirty line needs a write-back entry, which it keeps until its
  write is acknowledged and its response issued; when the bank's write-back buffer is full, the
  clean waits in the bank's request window and the requests behind it in that bank wait with it
  (requests pass the decision stage in arrival order). A clean of many dirty lines therefore
  shares the bank's write-back bandwidth with the live misses.

Reset
-----

Control state is reset: the queue pointers and count, the walker's state, barrier bank and
context pointers, the range register (it leaves the engine to every bank), the contexts' valid and walked bits, counts and status, the per-bank free-slot
vectors (all free), the response-valid flop, the ``done_o`` flop and the status output. The queue
storage, the walker's position, last position and request fields, and the output register's payload
are datapath registers loaded with enables and not reset; nothing reads them before they are loaded.
A reset drops every queued and running command without a ``done_o`` pulse; the register block and
the banks share the reset, so no response of a request issued before the reset arrives after it.

Time of a whole-cache walk
--------------------------

A partition or whole-cache command issues one request per line of the cache, a range of at most
the cache's line count one request per line of the range, whether the line is cached or not,
and a larger range one request per line of the cache (filtered walk). The walk itself takes one
cycle per request when the crossbar takes one per cycle; each bank then receives one request
every ``NumBanks`` cycles and accepts one per cycle, so the banks do not limit a walk over clean
or invalid lines.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Requests
     - Engine alone, ideal bank model
     - Whole cache, invalidate (clean, with dirty lines)
     - At 500 MHz
   * - Gateway
     - 16,384
     - 16,399 cycles
     - 16,396 cycles (clean: 16,396)
     - 32.8 us
   * - Controller
     - 256
     - 271 cycles
     - 268 cycles (clean: 893)
     - 0.54 us
   * - Smoke point
     - 1,024
     - 1,039 cycles
     - 1,036 cycles (clean: 1,159)
     - 2.1 us

"Engine alone" comes from a simulation of the engine outside the project's test suite, with a
bank model that takes a request every cycle and answers it eight cycles later: the request count
plus 15 cycles of command hand-over, walker start, round trip and completion. "Whole cache" is
the time from the command handshake to ``done_o`` of the whole-cache commands of the top-level
test ``maint`` (seed 1), with no other traffic and the few dirty lines that test leaves (a clean
of the controller, with two write-back entries, waits for their write-backs). Crossbar
arbitration against live traffic and bank replays add to these figures. The clean figures were
measured on an engine and bank that answered a clean before its write-back acknowledgement; they
predate the current RTL and have not been measured on it, where each dirty line adds up to a
memory write round trip to its own request.

Dirty lines
  Every dirty line in scope takes a write-back entry of its bank until the memory side
  acknowledges the write, and one of its bank's sixteen engine credits until the bank answers
  (after that acknowledgement). With ``NumWb`` entries per bank and a write round trip of ``L``
  cycles, a bank writes back at most ``NumWb / L`` lines per cycle; the engine keeps at most
  ``16 / L`` lines per cycle in flight per bank; a manager port moves at most one beat per
  cycle, ``MemDataW / 512`` lines per cycle, and serves ``NumBanks / NumMemPorts`` banks.

Credit figure
  The engine's credits must not be the limit: per bank they must cover the bank's share of the
  manager ports' write rate for a round trip, ``L * MemDataW / 512 * NumMemPorts / NumBanks``,
  plus the clean lines answered within the ten-cycle pipeline round trip. On Gateway that is
  ``110 * 0.25 * 2 / 4`` = 13.75 credits per bank at 0.9 of a beat per cycle or better, plus one
  line per cycle spread over four banks for about ten cycles (3 more): sixteen per bank, 64 in
  all, hold ``64 / 110`` = 0.58 lines per cycle, above the manager ports' 0.5; sixteen credits
  shared by all banks would hold 0.145. With sixteen per bank the engine does not limit a dirty
  whole-cache clean; the bank's write-back buffer does (eight entries per bank, ``4 * 8 / 110`` =
  0.29 lines per cycle on Gateway), as long as a bank holds a clean's write-back entry until the
  write is acknowledged. More credits per bank than ``NumWb`` plus the pipeline would only park
  cleans in a bank's request window in front of live requests.

Estimates for a cache full of dirty lines with ``L`` = 110 cycles (the 100-cycle memory model
plus the manager and bank); the measured figures are under "Measured maintenance times":

.. list-table::
   :header-rows: 1

   * - Configuration
     - Write-back limit (lines per cycle)
     - Engine credits limit (lines per cycle)
     - Manager ports limit (lines per cycle)
     - Whole-cache clean of a dirty cache
   * - Gateway
     - 4 x 8 / 110 = 0.29
     - 64 / 110 = 0.58
     - 2 x 0.25 = 0.5
     - about 56,000 cycles (113 us), set by the write-back buffers
   * - Controller
     - 1 x 2 / 110 = 0.018
     - 16 / 110 = 0.145
     - 1 x 0.125
     - about 14,000 cycles (28 us), set by the write-back buffer
   * - Smoke point
     - 2 x 4 / 110 = 0.073
     - 32 / 110 = 0.29
     - 1 x 0.25
     - about 14,000 cycles (28 us), set by the write-back buffers

A set/way command is one line request and its barrier (one SYNC per bank, answered once the
banks' earlier write-backs are acknowledged); without write-backs in flight its cost is set by
the register accesses that issue it (three APB writes and a status read, registers document,
"Maintenance command and interrupt"), with them by their write round trip.

Measured maintenance times
  The top-level test ``perf_maint`` (``dv/tests/axl_test_perf_maint.svh``) measures, with no
  other traffic, from the cycle after the APB write of ``MNT_CMD.GO`` completes to the cycle in
  which ``irq_maint_o`` rises (``IRQ_ENABLE.MNT_DONE`` set, ``IRQ_STATUS`` cleared before), so
  each figure includes the register block's clock-domain crossing in both directions:

  - ``maint_clean_dirty``: a clean of the whole cache with every line dirty (the capacity of
    the cache written as whole lines of one contiguous region, so that every way of every set
    holds a dirty line). Printed beside it: the lines per cycle achieved and the cycles at the
    manager ports' write rate (``NumMemPorts * MemDataW / 512`` lines per cycle);
  - ``maint_range_64m``: a clean of a 64 MiB range (1,048,576 lines, a filtered walk) with 64
    dirty lines of the range resident (in different sets) and the rest of the cache invalid;
  - ``maint_range_cache``: a clean of a range of exactly ``NumLines`` lines (the largest range
    walked by line) starting at the same base, the same 64 lines written again (one of them lies
    in that range).

  Every figure is printed as a ``PERF`` line with ``target=none``: the specification gives no
  figure for maintenance. The test passes on data and completion only: ``DONE_COUNT`` advances
  by one per command, the DRAM model holds the reference model's content of every line in the
  scope of each clean, and every line reads back the model's data.

  Figures of ``make test`` of the integrated design (``<build>/test/<cfg>/perf_maint.1.log``,
  seed 1):

  .. list-table::
     :header-rows: 1

     * - Configuration
       - ``maint_clean_dirty``
       - ``maint_range_64m``
       - ``maint_range_cache``
     * - Gateway
       - 32,898 cycles for 16,384 lines; the manager ports' rate (0.5 lines per cycle) would
         take 32,768 cycles
       - 16,414 cycles
       - 16,404 cycles
     * - Controller
       - 7,592 cycles for 256 lines; the manager port's rate (0.125 lines per cycle) would take
         2,048 cycles
       - 2,004 cycles
       - 274 cycles
     * - Smoke point
       - 7,373 cycles for 1,024 lines; the manager port's rate (0.25 lines per cycle) would
         take 4,096 cycles
       - 1,293 cycles
       - 1,043 cycles

  On Gateway the whole-cache clean of a dirty cache runs at the manager ports' write rate: a
  write-back's data entry frees at the hand-over to the manager and a record follows it to
  its B (``mem_mgr.rst``), so the eight data entries per bank are no longer held for the
  round trip. Controller and the smoke point stay below their ports' rate: their two and four
  data entries and four and eight records per bank are the limit there (not analysed
  further). Before that change the Gateway figure was 58,448 cycles (0.280 lines per cycle).
  The 64 MiB range costs what a walk of the cache costs (16,414 cycles on Gateway against at
  least 1,048,576 for a walk by line, which was not run), and the filtered walk of the whole
  cache costs about as much as the walk by line of the largest range walked by line.

Large ranges
------------

A range command of more lines than the cache holds (``line_hi - line_lo + 1 > NumLines``) is
not walked by line: the engine walks every (bank, set, way) of the cache as a whole-cache
command, and each of these requests carries ``range_match = 1``. The bank acts only on a valid
line whose line address lies in the range; every other request of the walk is answered without
a state change. The cost is then ``NumLines`` requests (16,384 on Gateway) whatever the size of
the range, instead of one request per line of the range (a 64 MiB range is 1,048,576 lines). A
range of at most ``NumLines`` lines is walked by line as before: it costs at most as many
requests as the filtered walk, and its requests go only to the lines it names.

Contract between the engine and the banks:

- Fields: ``axl_req_t.range_match`` (request record) and ``axl_mnt_range_t``
  (``line_lo``, ``line_hi``: inclusive line addresses, ``LineAddrW`` bits each), both in
  ``axl_pkg``. ``range_match`` is 1 only on the line requests of a filtered walk, which are
  set/way requests (``setway = 1``); it is 0 on every other request of every requester.
- Who holds the range: the engine, in one register driven on ``mnt_range_o`` to every bank's
  ``mnt_range_i``. The request does not carry the bounds (the crossbar stores no data part for a
  maintenance request, and 68 more header bits in every crossbar queue, request window and wait
  table entry would cost more than one register per bank). Each bank registers
  ``mnt_range_i`` (one cycle, reset to zero) beside its registered copy of the configuration,
  and its S3 decision reads that copy.
- When the range changes: the engine loads the register in the cycle its walker starts a
  filtered walk, and only then. At that point no request with ``range_match`` is outstanding:
  a filtered walk ends with the barrier, whose first SYNC goes only when every line request of
  the walk has been answered, and the walker starts the next command only after the last SYNC
  of the previous one. A request that has been answered is never replayed, so every request
  with ``range_match``, also one parked in the bank's wait table and replayed later, is decided
  under the range of its own command. The first request of a new filtered walk is on
  ``req_valid_o`` two cycles after the load at the earliest and then passes the crossbar's input
  register, the bank's request window and S1 and S2 before S3, later than the bank's one-cycle
  copy.
- Encoding of a filtered step: as a whole-cache step (``op`` of the command, ``setway = 1``,
  ``bank_valid = 1``, ``bank``, ``way``, the set index in ``addr[6+b+s-1:6+b]``,
  ``part_match = 0``, ``part = 0``) with ``range_match = 1``.
- Bank (S3, maintenance decision): a set/way request acts on way ``req.way`` when that way is
  valid, its partition matches (with ``part_match``) and, with ``range_match``, ``line_lo <=
  line <= line_hi`` for the line address ``line`` rebuilt from the way's corrected tag and the
  set (``axl_bk_tag_t.line``, as for a victim). Two 34-bit magnitude compares of the selected
  way's line address, in parallel with the partition compare. Everything else is the set/way
  maintenance decision unchanged: a way reserved by an MSHR waits for the install of its set, a
  dirty line to clean takes a write-back entry and is answered after its acknowledgement, and a
  way that is invalid or outside the range is answered at S5 without a state change.
- Completion, status, barrier, credits and interrupts: those of a whole-cache command. The
  barrier SYNCs are not filtered; they cover the write-backs that the bank accepted before them,
  among them those of dirty lines of the range that were evicted before the walk reached their
  way.

Timing
------

The deepest logic is the 34-bit position increment into the position register (an incrementer,
shallower than the 32-bit add of about 1.1 ns in the reference costs), the 34-bit equality
compare of position and last position (an XOR and a six-level AND tree) that ends a walk and
updates the context and walker flops, the 16-input priority encoder of the free slot into the
output register, and the 34-bit magnitude compare of the range check at the queue input, from the
register block's flops into the queue storage. A generic-gate synthesis (Yosys ``synth`` and
``abc`` to two-input gates, no delay target) gives 1,780 cells and 537 flops in every
configuration; its longest path, 34 levels, is the position increment mapped as a ripple chain,
which a timing-driven synthesis maps as a prefix incrementer. That synthesis predates the range
filter, which adds the 34-bit subtract ``line_hi - line_lo`` and the OR of its upper bits at the
queue input (beside the magnitude compare, from the same flops into the queue storage), a
two-way select of the first and last position at the walker's load, and the 68-bit range
register. ``make synth-units SYNTH_UNITS=maint NUM_CORES=2`` (Gateway, stock synthesis step and
OpenSTA at the slow corner, 2 ns clock, 400 ps input and output delays, no wire delay; settings in
``synthesis.rst``) on the engine described here: 5,971 cells, 835 flops, 775 um2, worst setup
slack +900.5 ps (``csr_i`` into a context count ``ctx_cnt_q``, an input path), register to
register +1,183.1 ps, hold +37.1 ps, no failing endpoint. Its output register already holds only
the 53 bits of ``axl_mnt_issue_t``; the request record is built after it.

In the bank the filter adds to S3 the two 34-bit magnitude compares of the selected way's line
address (after the tag's ECC correction and the way select) with the registered range, ANDed
into the maintenance decision beside the partition compare. That is the longest addition of this
feature to a timed path; it has not been timed. Should it not fit, the compares can be made per
way in parallel with the way select, or the bounds compared against the uncorrected tag with a
corrected tag forcing a replay; neither is built.

Assertions
----------

Parameter checks (``AXL_ELAB_CHECK``): a legal ``Cfg``; banks, sets and ways whose walk index of
``b + s + w`` bits covers every line; the walk index within a line address; the tag exactly
holds context and slot; credits and contexts are powers of two of their index widths; bank, way
and set indices fit the command record. Concurrent (Verilator with ``--assert``):

- commands: ``a_cmd_stable`` (handshake stability of the register block's command),
  ``a_cmd_op`` (never the reserved operation), ``a_cmd_setway_range`` and ``a_cmd_part_range``
  (operands inside the configuration);
- commands: also ``a_cmd_scope`` (a defined scope) and ``a_queue_bound`` (the queue count never
  above ``MaintQueueDepth``);
- credits: ``a_credit_bound`` (busy slots at most ``16 * NumBanks``), ``a_credit_ctx`` (the
  outstanding counts of the contexts add up to the busy slots), ``a_issue_no_credit`` (an issue
  takes a free slot of its bank);
- responses: ``a_rsp_slot_busy`` (the slot is outstanding), ``a_rsp_ctx_live`` (the slot's
  context is valid with a count above zero), ``a_rsp_kind`` (source and operation of a
  maintenance response, SYNC included), ``a_rsp_bank`` (the tag names a bank of the
  configuration), ``a_rsp_ready``;
- barrier and status: ``a_sync_drained`` (the first SYNC of a command goes only when every line
  request of it is answered), ``a_status_done`` (``status_o`` is zero between ``done_o``
  pulses), ``a_known_status``;
- range filter: ``a_range_stable`` (``mnt_range_o`` changes only when no request with
  ``range_match`` is outstanding), ``a_range_match_setway`` (``range_match`` only on a set/way
  line request), ``a_range_walk`` (a filtered walk is a range of more lines than the cache),
  ``a_range_by_line`` (a range walked by line has at most as many lines as the cache);
- walk and completion: ``a_walk_ctx`` (the walked context is valid and not walked),
  ``a_retire_walked``, ``a_walk_len`` (a walk never exceeds the lines of the cache),
  ``a_walk_bound`` (a walk of the cache stays within its last position and its way mask);
- status: ``a_busy_cmds`` (``busy_o`` equals "commands taken minus ``done_o`` pulses is not
  zero"), ``a_busy_queue``, ``a_done_busy``;
- output: ``a_req_stable`` (handshake stability), ``a_known_ctrl`` and ``a_known_req`` (known
  outputs outside reset).

What was run
------------

- On the engine and bank with the filtered range walk (this document), before the
  write-back record change, Verilator 5.052, ``COVERAGE=0``, seed 1: the top-level tests
  ``perf_maint``, ``maint``, ``race_spm``, ``reg_features``, ``smoke`` and ``random`` in
  Gateway, the controller configuration and the smoke point (``make BUILD=<dir> COVERAGE=0
  <dir>/test/<cfg>/<test>.1.res``): all passed; the figures of "Measured maintenance times"
  are from these ``perf_maint`` runs. Of them only ``perf_maint`` issues a range of more lines
  than the cache (a clean; ``maint`` issues ranges of 64 lines or fewer, walked by line). No
  test of this suite yet checks an invalidate or clean-and-invalidate of a large range, a
  large range beside live writes, or that lines outside the range are left alone. ``make
  lint-top`` (three configurations), the unit lint of ``axl_maint``, ``axl_bank`` and
  ``axl_xbar``, ``make elab-top`` and the unit elaboration of the same three: clean. The bank
  unit tests ``tb_axl_bank_ctl`` and ``tb_axl_bank_ecc_ctl`` (seed 1; their bank has the new
  range input tied to zero and issues no request with ``range_match``): passed.
- Outside the suite (a throw-away test on a copy of the testbench, controller configuration,
  seed 1, not kept in the repository): eight dirty lines inside a range of four times the
  cache's line count and nine dirty lines just outside it (one below, eight above); an
  invalidate of the range (a filtered walk) left DRAM untouched and the lines outside it read
  back their written data (scoreboard), the lines inside read back DRAM content changed behind
  the cache; a clean-and-invalidate of a range covering both then wrote the nine outside lines to
  DRAM and dropped them. It passed. The tests of the feature for the suite are still to be
  written from this document.
- On the engine described here (way-mask and barrier commands, status, credits per bank):
  ``make lint-units`` for ``axl_maint`` and the top-level Verilator and slang lint of the three
  configurations (``make lint-top``: no message on ``rtl/maint``); the top-level test ``maint``
  and the suite tests listed in the prefetcher document, "Measured results". The register block
  issues the way-mask scope (``MNT_WAYS``, and the scratchpad drain) and the barrier scope
  (register document, "Field notes", ``MNT_CMD`` scopes); this document records no top-level
  run of those two scopes. The runs below were made on an earlier engine without them and
  predate the current RTL.
- Lint of the engine under a wrapper that instantiates it with ``CfgGateway``,
  ``CfgController`` and ``CfgSmoke``: ``verilator --lint-only -Wall`` with ``lint/verilator.vlt``
  and ``lint/verilator_unit.vlt``, ``slang`` with ``lint/slang.f`` and ``lint/slang_unit.f``,
  Yosys ``read_slang`` with ``syn/elab.ys``, and ``slang`` with ``lint/slang_elab.f``: clean.
  Verible format and line-length checks: clean.
- A simulation of the engine alone in the three configurations, outside the project's test
  suite: random commands of every scope and operation with random gaps, a bank model
  with random backpressure and responses in random order, expected request streams built from
  the rules of "Requests", done checked against the responses of each command, ``busy_o``
  checked every cycle, a reset in the middle of traffic, and the walk times above. It passed.
- The top-level test ``maint`` (every scope and operation, the queue and the completion status,
  and the race of a range clean overlapping live writes), with the variable that stops its race
  traffic held as a class member (a process forked with ``join_none`` in Verilator sees a copy of
  the task's local variables, so the race traffic otherwise never stops): passed in the
  controller configuration (seeds 1, 3, 4), the smoke point (seed 1) and Gateway (seed 1). Seed 2
  stopped in every configuration at reset, on an assertion of the register block's APB reset
  synchronizer, before any maintenance command.
- With cleans answered once their write-back is acknowledged (an engine still without the
  way-mask and barrier scopes): the top-level test ``maint`` in Gateway, seeds 1 and 2, passed; seed
  3 failed in its partition step on two lines that an earlier set/way step of the test had left
  cached in partition 0, which the partition-1 clean and invalidate correctly skips (a line keeps
  the partition that allocated it; the test expects the lines it writes from partition 1 to be
  cleaned). The bank unit tests of the controller and smoke configurations passed.
- Not run: timing with the platform library; the whole-cache walk time inside the whole cache.
