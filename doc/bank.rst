Cache bank microarchitecture
============================

This document describes ``axl_bank`` and the units inside it: the five-stage pipeline (with a
sixth stage for the atomic unit and in-place correction), the tag and data arrays, the request
window with hazard replay, the write merge buffer, the MSHR file ``axl_mshr``, replacement
``axl_repl``, the write-back buffer ``axl_wbuf``, the atomic unit ``axl_amo`` with its ALU
``axl_amo_alu``, scratchpad and maintenance operations, and the patrol scrubber ``axl_scrub``. The
ports are those of the architecture document, section "Unit boundaries", entry "Bank".
Parameters of every module: ``Cfg`` (``axl_pkg::axl_cfg_t``, default ``CfgGateway``);
``axl_bank`` also takes ``BankIdx``.

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``rtl/bank/axl_bank_pkg.sv``
     - private types: pipeline operation, S3 action, tag entry
   * - ``rtl/bank/axl_bank.sv``
     - top: stage registers S2 to S5, S4 datapath, merge-buffer port, response queue,
       observation points, the bank's assertions
   * - ``rtl/bank/axl_bank_s5.sv``
     - S5 datapath: FILL/CRIT registers, write merge and its poison, response record,
       write-back push record
   * - ``rtl/bank/axl_bank_evt.sv``
     - error record sources, queue and output register; prefetch event register
   * - ``rtl/bank/axl_bank_front.sv``
     - request window (replay), fill target sequencer, reset sweep, S1 arbitration
   * - ``rtl/bank/axl_bank_wait.sv``
     - wait table: parked requests, wake-up reasons, per-line order, replay choice
   * - ``rtl/bank/axl_bank_wds.sv``
     - write data store: write data, strobes and compare value of the accepted requests
   * - ``rtl/bank/axl_bank_excl.sv``
     - exclusive reservation table (S3)
   * - ``rtl/bank/axl_bank_pmu.sv``
     - performance event register (``pmu_evt_o``, see "Performance events")
   * - ``rtl/bank/axl_bank_tag.sv``
     - tag array (one RAM word per set holding every way), set words of S2 to S4 with
       forwarding, tag write register, SECDED decode, compare
   * - ``rtl/bank/axl_bank_ctl.sv``
     - S3 decision: hit, merge, allocation, hazards, resource checks
   * - ``rtl/bank/axl_bank_data.sv``
     - data array (``axl_ram_1p``), write encode at S4, read decode at S5
   * - ``rtl/bank/axl_bank_wmb.sv``
     - write merge buffer
   * - ``rtl/mshr/axl_mshr.sv``
     - MSHR file
   * - ``rtl/repl/axl_repl.sv``
     - tree pseudo-LRU state array, victim choice within a way mask, update
   * - ``rtl/wbuf/axl_wbuf.sv``
     - eviction and write-back buffer
   * - ``rtl/amo/axl_amo.sv``
     - atomic unit: S5-to-S6 word register, ALU instance, atomic miss table
   * - ``rtl/amo/axl_amo_alu.sv``
     - 8-byte atomic ALU (combinational, S6)
   * - ``rtl/ecc/axl_scrub.sv``
     - patrol scrubber: interval counter and (set, way) walk

File lists: ``rtl/bank/bank.f`` (the whole bank, including the five lists below),
``rtl/mshr/mshr.f``, ``rtl/repl/repl.f``, ``rtl/wbuf/wbuf.f``, ``rtl/ecc/ecc.f`` and
``rtl/amo/amo.f`` (the atomic unit and its ALU). They name only their own files; the
package, the include directory and the common cells come from the top-level list.

Derived sizes
-------------

``b = cfg_bank_sel_w``, ``s = cfg_set_w``, ``Sets = cfg_sets``, ``Ways = NumWays``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Gateway
     - Controller
     - Smoke point
   * - Sets, set bits ``s``
     - 256, 8
     - 64, 6
     - 64, 6
   * - Tag bits (``cfg_tag_w``)
     - 26
     - 28
     - 28
   * - Tag entry + check bits per way
     - 32 + 7
     - 34 + 7
     - 34 + 7
   * - Tag word per set (``Ways`` entries), tag array
     - 624 bits, 256 x 624
     - 164 bits, 64 x 164
     - 328 bits, 64 x 328
   * - Tag array on ASAP7 (``axl_ram_1p_asap7``, least footprint)
     - 3 ``fakeram7_256x256``
     - 1 ``fakeram7_64x256``
     - 2 ``fakeram7_64x256``
   * - Data array words (``Sets * Ways`` x 576)
     - 4096
     - 256
     - 512
   * - Reset sweep (``Sets * Ways``)
     - 4096 cycles
     - 256 cycles
     - 512 cycles

Address fields of a line address ``line`` (34 bits): set index ``line[b+s-1:b]``; tag
``{line[33:b+s], line[b-1:0]}`` (every other bit, so the line is rebuilt from tag and set).

Arrays
------

Tag array
  One single-port ``axl_ram_1p`` of ``Sets`` words; a word holds every way of one set, way ``w``
  in bits ``[w*RamW +: RamW]`` (``RamW = TagEntW + EccW``, the entry and its check bits). Every
  configuration uses the one-port array: the shipped ones are all above the 4,096-bit flop
  budget of the ASAP7 flow (table above) and map onto the platform's one-port macros, which
  have no write mask. The read is used at S1 by every operation (address: the operation's
  set). A tag write of one way at S4 writes the whole set word: the S4 operation's own set word
  with that way's entry replaced (read-modify-write; the other ways keep their codewords as
  read, so a stored error is neither corrected nor moved by a write of another way). The set
  words in S2 and S3 take every newer write of their set (forwarding), so that the word an S4
  write modifies is the set's current content; "Tag word read-modify-write" under "Request
  window, hazards and replay" gives the argument. The write word goes into a write register
  (``wr_word_q`` of ``axl_bank_tag``) and lands in the array in the next cycle, so that the
  macro's address, enables and write data come from flops. In the cycle a write lands the RAM
  is not read (``tag_blocked``, a register). A REQ of the landing write's set (``tag_land_set``,
  the write register's set) may still issue in that cycle: the word that lands is its set's
  current content, so ``axl_bank_tag`` keeps it in a landed-word register (``lnd_word_q`` and
  its set ``lnd_set_q``, loaded by every landing write) and the operation takes that register
  at S2 in place of the RAM data. No REQ of another set, no FILL and no SCRUB issues in that
  cycle; a TGT, CRIT or MRSP, which write no tag and use no tag entry, may issue. A FILL that
  could issue but for the landing write holds the REQ of the landing set too: an operation
  that writes a tag lands four cycles after its issue, so while the FILL waits no new write
  is started and the landings stop within four cycles; without this hold, requests of the
  landing sets could keep a write landing in every cycle and the FILL out.

Tag entry (LSB first)
  ``tag[TagW-1:0]``, ``part[2:0]`` (partition that allocated the line, for maintenance by
  partition), ``prefetched`` (filled by a prefetch and not yet hit by a demand access),
  ``dirty``, ``valid`` at the top. The whole entry is protected by one SECDED code
  (``axl_secded_enc``/``dec`` with ``DataW = TagEntW``). An all-zero entry with its check bits is
  "invalid". There is no "poisoned" bit: see "Errors". A way's slot of the set word holds the
  entry in its low bits and the check bits above it.

Data array
  One ``axl_ram_1p`` of ``Sets * Ways`` words of 576 bits, address ``{set, way}``. The port's
  request, write enable and address are decided at S3 for the S4 cycle (the operation entering
  S4: its read, or a FILL's write at the way of its MSHR, read at S3; else a planned
  merge-buffer drain; the reset sweep, one cycle behind the front's) and registered inside the
  wrapper (``RegCtl``: on ASAP7 one copy of the address, write enable and chip enables per
  macro column); the write data is encoded at S4. Word ``w`` of
  the line (bytes ``8w`` to ``8w+7``) is in bits ``[64w+63:64w]``, its eight check bits in
  ``[512+8w+7:512+8w]``. Every access moves one whole line: a read for a read hit, a write hit
  other than a full-line write (old line for the merge), a dirty victim, a target of a fill, a
  clean, a scratchpad access other than a full-line SPM_WRITE; a write for a fill install or a
  merge-buffer drain. A full-line write (``req.full_line``) replaces its line and does not read
  it; its S4 cycle leaves the port to a drain. There is no partial write: merges happen in
  the write merge buffer. A poisoned word is stored with its data as merged and its check bits
  XOR ``PoisonEcc`` = ``0x49`` (check bits 0, 3 and 6 inverted), the poison mark of "Errors".
  A fill install or a merge-buffer drain may carry an armed error injection ("Errors" says
  which).

Replacement state
  ``axl_repl`` holds ``Ways - 1`` tree bits per set in ``axl_ram_2p`` arrays (read at S1,
  written at S4): one array where ``Sets * (Ways - 1)`` is at most 4,096 bits (every shipped
  configuration; Gateway 256 x 15), else the smallest power of two of arrays of at most 4,096
  bits each, selected by the high set bits (``gen_ram_chunks``; the test configuration
  ``bank1m`` of ``cfg.mk``, one bank of 16 ways holding 1 MiB: four arrays of 256 x 15). Each
  array has its own read and write port, so the update of S4 proceeds in the cycle of any S1
  read. The update is a read-modify-write of the set's state; the states in S2 and S3 take
  every newer update of their set (forwarding, as for the tag words), so no update is lost,
  however close together the accesses to one set are.

Nothing relies on RAM content after reset: a reset sweep walks every ``{set, way}``, one per
cycle (``Sets * Ways`` cycles after reset, see the table). In each cycle it writes one whole set
word of the tag array, every way invalid (all zero: the check bits of the all-zero entry are
zero), through the tag write register, zero into the replacement state of the set, and a zero
line with its check bits into the data word ``{set, way}``. Zeroing the data array means that a
scratchpad line that was never written reads as zero with OKAY, and that the scrubber finds no
error in a line that was never written. ``req_ready_o`` stays low (and no refill beat can
arrive, no MSHR being allocated) and ``idle_o`` low until the sweep is done: ``req_ready_o`` rises
in the cycle after the front's last sweep cycle, ``Sets * Ways + 1`` cycles after reset is
released. The last tag word and data line of the sweep land in that cycle (both arrays write
through registers, one cycle behind the front), before any operation can reach S4; a request
accepted in the first ready cycle issues at S1 in that cycle only if it is of the last swept
set, and then reads the landed (all-invalid) word.

Pipeline
--------

One operation enters per cycle. Kinds: a request (REQ) from ``req_i``; a fill install (FILL) of
an MSHR; a fill target (TGT), answering a secondary read target of an installed line; a
critical-beat response (CRIT), answering the primary read of an MSHR from its line buffer once the
words that read needs have arrived; a
maintenance response (MRSP), answering a clean whose write-back the memory side has
acknowledged; a scrub step (SCRUB) of the patrol scrubber; a bubble (no operation, lets the write
merge buffer drain).

.. list-table:: Stages
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S1
     - Arbitration, highest first: reset sweep; TGT; CRIT (the lowest MSHR whose primary read
       can be answered); FILL (the head of the fill queue, unless its MSHR still owes a CRIT,
       else a full-line write MSHR that needs no refill); MRSP (the lowest write-back entry holding an
       acknowledged clean, else a SYNC whose write-backs are acknowledged); a forced bubble when
       the merge buffer holds ``Depth - 1`` entries or more; REQ: a replay of the wait table
       (lowest eligible entry), else from the request window (a replayed request) or directly
       from ``req_i``; SCRUB
       (ahead of REQ once the step is urgent: see "Errors"). A REQ, FILL, TGT, CRIT or MRSP is issued
       only when the response queue has room for every operation in S2 to S5 plus this one. An
       ATOMIC request is held for one cycle while S2 holds an ATOMIC of the same set (see
       "Atomics"). In a cycle in which the tag array is written (a tag write of the previous
       cycle lands) no FILL or SCRUB is issued, and a REQ only if it is of the written set (it
       takes the landed word; see "Tag array") and no FILL waits for the write; an eligible
       replay held so holds the window requests too. The tag word and replacement state of
       the operation's set are read. FILL and CRIT read the line address of their MSHR. A CRIT
       issued while S3 is empty enters S4 at the issue edge (S2 and S3 stay empty for it); with
       S3 busy it goes through S2 and S3.
   * - S2
     - Tag RAM data out (or the landed word), registered. MSHR lookup of the line against
       every entry in parallel (line match, ways of the same set reserved by an MSHR),
       write-back buffer lookup (entries of the line not yet handed to the memory side);
       results registered.
   * - S3
     - SECDED decode of every way's tag entry, tag compare (hit vector, one-hot), hit way
       encode. Victim choice. Decision (the action, below): hazard check, resource checks,
       squash. Decision and the tag entry to write are registered. A CRIT has no decision here
       (no tag or array access, no state change), which is why it may skip S2 and S3.
   * - S4
     - Data array access of the operation (read or write), or a merge-buffer drain when the
       operation does not use the array (the port's owner, address and enables were decided at
       S3 and registered). Tag write (into the tag write register; it lands in the array in the
       next cycle), replacement update. MSHR allocation, target merge, write-data merge, install
       (read of the entry, release). FILL takes the line of its MSHR's line buffer (refill beats
       and merged write bytes) and encodes it. CRIT reads the line buffer, the primary target and
       the response of the beats arrived.
   * - S5
     - Data SECDED check and correction of eight words; forwarding from the merge buffer;
       byte merge of a write into the merge buffer; push of a victim, a cleaned line or a
       non-allocating write into the write-back buffer; response into the response queue (its
       output register is ``rsp_valid_o``); error record; write observation; prefetch event. An
       atomic hit writes the line it read into the merge buffer and registers the 64-bit word of
       its address and its operands for S6; a line read at S4 with a corrected single-bit error
       is written into the merge buffer (in-place correction).
   * - S6
     - Atomic ALU on the 64-bit word of the atomic's address; the new word is written into the
       merge-buffer entry of the line (written at S5) at the end of the cycle.

A read hit leaves ``req_i`` in cycle ``c`` (S1) and is on ``rsp_valid_o`` in cycle ``c + 5``.

S3 actions of a request (the first matching line applies; "hit" means a valid way whose tag
matches; a way with an uncorrectable tag error is neither a hit nor valid):

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Condition
     - Action
   * - set hazard (see "Hazards")
     - squash, replay at once
   * - READ, hit
     - RD_HIT: S4 read, S5 respond with the line (``rsp.poison``: its uncorrectable words); PF_HIT
       event and ``prefetched`` cleared on the first demand hit of a prefetched line
   * - WRITE, hit
     - WR_HIT (needs a merge-buffer entry): S4 read (none for a full-line write, which replaces
       the line), S5 merge into the merge buffer and acknowledge; ``dirty`` set at S4 if it was
       clear
   * - READ, MSHR of the line
     - MERGE_RD if the entry has a free target (4 secondary targets), else squash and wait
   * - WRITE, MSHR of the line
     - MERGE_WR if the entry has no read target: bytes into the entry's pending data,
       acknowledge at S5; else squash and wait (an earlier read target must not see a later
       write)
   * - READ or WRITE with ``alloc``, miss
     - ALLOC (needs a free MSHR, a victim way, and a write-back entry if the victim is dirty):
       victim way reserved, its tag invalidated at S4, a dirty victim read at S4 and pushed at
       S5; a write is acknowledged at S5 (its bytes are the MSHR's pending data); a full-line
       write needs no refill
   * - WRITE without ``alloc``, miss
     - WR_AROUND (needs a write-back entry): pushed at S5 with its strobes, acknowledged
   * - PREFETCH, hit or MSHR of the line
     - PF_DONE: respond at once to the prefetcher
   * - PREFETCH, miss
     - ALLOC flagged prefetch if the MSHRs free at the S3 decision (the MSHR file's free count
       less an allocation by the older operation in S4) number more than
       ``csr_i.pf_mshr_reserve`` (a reserve of 0 lets a prefetch take the last free MSHR) and a
       victim way (and, for a dirty victim, a write-back entry) is available; else PF_DONE answered
       with ``rsp.pf_drop = 1`` (dropped, no fill; the prefetcher may issue it again). A prefetch
       that hits or finds an MSHR of its line is answered PF_DONE with ``pf_drop = 0``
   * - ATOMIC, hit
     - AMO (needs a merge-buffer entry): S4 read, S5 answer with the old line (SLVERR if
       its operand word is uncorrectable: see "Errors") and write the line into the merge
       buffer, S6 compute and write the result word into that entry; ``dirty`` set at S4 if it
       was clear. The operation is ``upd`` for S4 to S6,
       which locks the line (see "Atomics")
   * - ATOMIC, MSHR of the line
     - squash and wait for the install
   * - ATOMIC, miss
     - ALLOC without a target (the allocation goes on to S4 although the atomic is squashed),
       then squash and wait; after the install the atomic is replayed and hits. If that refill
       failed, the replayed atomic is answered with its response (ERR_RSP)
   * - CLEAN, INVAL, CLEAN_INVAL
     - MAINT: the line is the hit way (by address) or ``req.way`` of the set in ``req.addr``
       (``req.setway``); with ``req.part_match`` only a line whose partition is ``req.part``;
       with ``req.range_match`` (set/way only) only a line whose address (``line`` of the
       decoded entry) lies in the registered copy of ``mnt_range_i`` (maintenance document,
       "Large ranges"). A
       line in flight (MSHR of the line, or the way reserved by an MSHR) squashes and waits for
       its install. A dirty line to clean (CLEAN, CLEAN_INVAL; needs a write-back entry) is read
       at S4 and pushed at S5 as a whole line; CLEAN writes the entry back with ``dirty``
       clear, INVAL and CLEAN_INVAL write it invalid and drop its merge-buffer entry. A request
       that pushed a line is answered when the memory side acknowledges that write-back (the
       write's B response): the push carries the request's tag and operation, the write-back
       entry keeps them, and an MRSP operation answers the request after the acknowledgement
       (see "Write-back buffer"), so that the line is in memory when the requester sees the
       response. A CLEAN or CLEAN_INVAL by address of an absent line (no MSHR) whose newest
       data is in the write-back buffer (an entry of the line not yet acknowledged: a victim
       just evicted, a write around, pending bytes of a failed refill; lookup registered at S2,
       ``lk_busy``) parks until a write-back entry is freed and is replayed, so it is answered
       only after that write-back was acknowledged. So does a CLEAN or CLEAN_INVAL by address of
       a present line that is clean (nothing to push) while ``lk_busy`` is set: an older clean or
       eviction of the line pushed it and its write-back is not yet acknowledged. A dirty present
       line pushes itself and is answered after its own acknowledgement, which the write-back
       buffer orders after the older ones of the line (``dep``). Any other maintenance request
       (INVAL, a clean line with no write-back of it in flight, an absent line with none, a
       request by set and way, which has no line before S3 and is covered by its command's
       barrier) is answered at S5
   * - SYNC
     - SYNC: no lookup and no state change. At S5 the write-back buffer marks every entry not
       yet acknowledged (every write-back the bank accepted before the SYNC: pushes of older
       operations happen at their S5, before this one); once the marked entries are all
       acknowledged, an MRSP answers the SYNC with OKAY or the first error response among
       those acknowledgements. One SYNC at a time: a SYNC that finds one pending (in the
       buffer, or in S4 or S5) parks until a write-back entry or the pending SYNC is freed
   * - MRSP
     - MNT_RSP: no lookup and no state change; S5 answers the clean (or SYNC) named by the
       operation (source maintenance, its tag and operation) with the response of its
       write-back's acknowledgement in ``rsp.resp`` (OKAY, SLVERR or DECERR), so that the
       maintenance engine can report a status per command; a write-back answered with an error is
       also reported by its error record (``AXL_ERR_MEM_WRITE``), as for any write-back
   * - SPM_READ, SPM_WRITE
     - at ``{set, req.way}``, no tag compare: DECERR (no state change, no reservation) when
       ``req.way`` is not a scratchpad way in ``csr_i.spm_ways``; otherwise as RD_HIT or WR_HIT
       on that way, without tag or replacement update. Exclusive: as READ and WRITE (see
       "Exclusive reservations"): an exclusive SPM_READ sets its reservation and answers
       ``exokay``; an exclusive SPM_WRITE without a valid reservation of its line is ERR_RSP
       with OKAY (nothing written, no wait for a merge-buffer entry). A scratchpad line is never
       invalidated, so only a full-line SPM_WRITE ends the poison of its words (see "Errors")
   * - scrub step (SCRUB)
     - the line of the step's way is read at S4 if the way holds a valid line or is a
       scratchpad way, and checked at S5; a set hazard drops the step, which the scrubber
       issues again

"Squash and wait" (a resource or an install is missing) parks the request in the wait table
(see "Wait table") with the event it waits for; only when the table is full does it hold the
request window as a squash.

Request window, hazards and replay
----------------------------------

Every accepted request is written into a four-entry request window (``axl_bank_front``) and
stays there until it passes S3 without a squash or is parked in the wait table. S1 issues from the
window at the issue pointer, or directly from ``req_i`` when every window entry has been issued
(same cycle, no added latency). ``req_ready_o`` is high while the window has a free entry and the
reset sweep is done; it depends on registers only.

A squash at S3 kills the REQ in S3, any REQ in S2 and any REQ being issued at S1 (FILL, TGT
and SCRUB are never killed), and moves the issue pointer back to the oldest entry, which is the
squashed request (or, when the squashed request is a replay of the wait table, the oldest
window request not yet passed). Window requests therefore always pass S3 in arrival order,
across replays: a request behind a replayed one is replayed too. The cost is three cycles per
squash. A killed replay of the wait table is offered again by the table. A request that parks
is not a squash: it leaves the window and the requests behind it in S2 and S1 go on.

Set hazard: an operation that changes what a lookup of its set sees (tag write, MSHR
allocation, target or write merge into an MSHR, FILL, push into the write-back buffer, atomic) is
marked ``upd``. Its effects are visible to operations that read the set at S1 or S2 four cycles
after it left S3. A request in S3 whose set equals the set of an ``upd`` operation in S4, S5 or
S6 is squashed. Older operations are always ahead, so no younger request can use a stale tag,
stale MSHR match or stale write-back match. The one exception is an atomic in S3 behind an
atomic hit on the same line in S5 or S6 (see "Atomics").

Tag word read-modify-write. A tag write (a request's tag update or in-place correction at S4,
a FILL's install, the reset sweep) writes the whole set word, so a write built from a stale
word would undo an older write of another way of the set. The argument that it never does:

- The pipeline never stalls, so the operation in S2, S3 or S4 is the one that read at S1 one,
  two or three cycles earlier, and ``axl_bank_tag`` carries its set with its word. A write made
  at S4 in cycle ``c`` sits in the write register in ``c + 1`` and lands at the end of
  ``c + 1``; no RAM read is performed in a cycle in which a write lands.
- A RAM read performed at S1 in cycle ``t`` sees every write made at S4 up to ``t - 2`` (a write
  made at ``t - 1`` lands at ``t`` and would have blocked the RAM read). A read in a cycle ``t``
  in which a write lands is of the landing write's set (the front issues no other operation that
  needs it) and takes the landed word at ``t + 1``: that word was built at S4 in ``t - 1`` from
  the set's content after every older write, so it holds every write of the set made up to
  ``t - 1`` (the landing write is the only write made at ``t - 1``). Either read misses
  the writes made at ``t``, ``t + 1`` and ``t + 2``. At ``t + 1`` (S2) the word takes the write
  register (made at ``t``) and this cycle's write (made at ``t + 1``) if they are of its set; at
  ``t + 2`` (S3) it takes this cycle's write (made at ``t + 2``). The newest matching write
  wins. At S4 (``t + 3``) the word is the set's content after every older write, whatever the
  kinds of the operations: two requests of one set, a FILL behind a request (a FILL is never
  squashed by the set hazard and needs no squash for its tag write), an atomic behind an atomic
  hit of its line (exempt from that set hazard), scrub steps.
- Every operation that writes a tag reads its set word at S1: FILL and SCRUB are not issued in
  a cycle in which a write lands, and a REQ only when it is of the landing set (the front's
  ``tag_blocked_i`` and ``tag_land_set_i``; asserted at S1 as ``a_tag_read_blocked`` in
  ``axl_bank`` and ``a_land_fill_scrub``, ``a_land_req_set`` in ``axl_bank_front``).
  ``axl_bank_tag`` counts a read in a landing cycle as performed only when its set, compared
  at S2 with the landed word's set, matches, and asserts that each write's operation performed
  its read, of the set it writes (``a_wr_own_read``). TGT, CRIT and MRSP may issue in such a
  cycle whatever their set; they use no tag entry and never write a tag.
- In-place correction writes the corrected entry of one way into that way's slot of the current
  word; the other ways, with any error they hold, are written back as read.
- The reset sweep writes whole words of every way invalid, one set per cycle, while no
  operation is in the pipeline; its last word lands in the cycle after the sweep, in which the
  front issues no FILL or SCRUB, and a REQ only of the last swept set, which reads the landed
  word.
- An armed error injection flips bits of the written way's entry in the word being written
  (fired only by a write of that way, or of its set and way); the flipped word is what lands,
  and what forwarding hands to younger operations, so array and words in flight agree.
- A bit flipped in the array from outside (an upset, or a testbench's storage injector) after
  an operation's read of that set and before its tag write is overwritten by that write; an
  upset found by a read stays in the word and is carried as read.

The set hazard is unchanged and still protects the S3 decision: the S3 view includes the writes
made up to the cycle before, not the one of the operation in S4 in the same cycle. A simulation
check, ``a_wr_word_current``, compares the word each S4 write modifies with a shadow of every
landing write (a set whose array word was changed from outside is not checked until it is
written again); ``a_lnd_word_current`` compares the landed word read at S2 with the same
shadow.

Merge-buffer ordering is handled without a squash: the buffer is read at S5 and written at S5
(write merge, atomic line, corrected line) or S6 (atomic result word), so every older write to
the line is in it
(or drained into the array before the S4 read) when a younger operation reads it at S5.

Wait table
----------

A request that cannot complete at S3 for want of an event is parked in the wait table
(``axl_bank_wait``) and leaves the request window; the requests behind it in S2 and S1 are not
killed and requests to other lines keep passing S3 (architecture, "Waiting requests").

Size
  ``wait_depth(Cfg)`` entries (``axl_bank_pkg``): one per MSHR, at most ``MaxWait`` = 8: 8 on
  Gateway and the smoke point, 4 on Controller. Argument: a parked request waits for an install,
  a free MSHR, a free write-back or merge-buffer entry, or an older parked request of its line.
  With every MSHR busy each install frees one MSHR and answers its targets, so the requests that
  one refill round trip can turn into commits are bounded by the MSHRs; more entries than MSHRs
  hold requests that replay only to park again, while fewer make the window hold (the fall-back
  below), which stops every request behind the oldest one, hits included. Gateway keeps 8 of its
  16 (the record index ``WaitIdxW`` is 3 bits and the write data store index 4 bits; 16 entries
  would need 5 and 22 store entries). Measured with the simulation-only occupancy count of
  ``axl_bank_wait`` (plusarg ``+axl_wait_stats``, which prints the cycles spent at each number of
  valid entries; figures in "Wait table occupancy" below).

Entry
  ``{valid, inflight, ready, wake, dep, setlike, amo_own, resp, req}``. ``req`` is the bank's
  request record (``axl_bk_req_t``, 101 bits, see "Write data store"): the request without its
  write data, strobes and compare value, which stay in the write data store under the record's
  ``wd`` index until the replay commits and the request leaves S5. The line the table compares
  is read from ``req.addr``. ``wake`` is the wake-up reason (``axl_bk_wake_t``),
  ``dep`` one bit per entry, ``resp`` the failed refill of a parked atomic.

Which requests park (the S3 wait conditions of the action table)
  .. list-table::
     :header-rows: 1
     :widths: 60 40

     * - Condition
       - Wake-up reason
     * - READ to an MSHR with four secondary targets; WRITE to an MSHR holding a read target;
         ATOMIC whose line has an MSHR; ATOMIC after its own allocation (the allocation goes on
         to S4); maintenance by address on a line in flight
       - ``line``: a FILL of its line at S4
     * - maintenance by set and way on a way reserved by an MSHR
       - ``set``: a FILL of a line of its set
     * - miss (READ, allocating WRITE, ATOMIC) without a free MSHR or without a victim way
       - ``fill``: any FILL (an MSHR and its reserved way are freed)
     * - ATOMIC miss while every entry of the atomic unit's miss table is taken, counting an
         allocation in S4 (``amo_miss_depth`` entries, see "Atomics")
       - ``amo``: an entry is free (``amo_busy`` low, a level: the FILL of a tracked line, or
         the commit of the atomic that takes its failed refill, has freed one). Waking such an
         atomic at every FILL would replay it at each install of another line, each replay
         taking an S1 slot and parking again
     * - miss with a dirty victim and no write-back entry; WRITE without allocation or clean of
         a dirty line without a write-back entry; clean by address of a line (absent, or present
         and clean) with a write-back of it not yet acknowledged (``lk_busy``)
       - ``wb``: a write-back entry freed
     * - WR_HIT, SPM_WRITE or ATOMIC hit without a merge-buffer entry
       - ``wmb``: a merge-buffer entry freed
     * - any request whose line has a parked request (below)
       - none: only the older entries

  A hit waits only for the merge-buffer entry it writes, never for an MSHR or a write-back entry.

Wake-up
  An entry becomes ``ready`` when its event happens; an event in the cycle of the park counts, so
  that an event between the S3 decision and the table write is never lost. Events are compared in
  the table: the FILL's line (``m_inst_line`` at S4) against every entry's line and set (one 34-bit
  compare per entry), the strobes ``wb_free_evt``, ``wmb_free_evt`` and the FILL itself, and the
  level ``!amo_busy``. The decisions that lead to a park are never stale: the MSHR, reserved-way and
  write-back lookups are registered at S2 without the entries released in that cycle, and a FILL of
  the set in S4 to S6 is a set hazard for the request in S3; the free counts (MSHR, write-back,
  merge buffer) are read at S3 in the cycle of the decision.

Order per line
  At S3 the line of every request that is not a replay is compared with every valid entry (same
  line; for set/way maintenance and scratchpad operations, which have no line address, the same
  set on either side). A match parks the request behind those entries whatever its own action
  (a hit too): ``dep`` is the match vector. An entry is eligible for replay when it is
  ``ready``, not ``inflight`` and its ``dep`` entries have all left; ``dep`` bits clear when an
  entry is freed. The lowest eligible entry is offered at S1, after TGT, FILL and MRSP and ahead
  of new requests, and is not held by the window's wait. Parked requests of one line therefore
  replay oldest first, one at a time (the next one is eligible only when the older one has
  committed). A request parked after an entry is always younger than it: every parked request
  passed S3 from the window in arrival order before any later window request reached S3.

Replay
  The replay carries ``replay`` and its entry ``wt`` through S2 and S3. At S3: a commit frees
  the entry (``wt_free_evt``); a wait parks it again in place, with the new reason, and its
  dependants keep waiting (``park_again``); a set-hazard squash makes it eligible again
  (``retry``). A replay killed at S2 or S1 by the squash of an older operation is eligible
  again. A parked atomic that allocated its MSHR (``amo_own``) records a FILL of its line with an
  error in ``resp``; its replay is answered with that response (ERR_RSP) instead of allocating
  again.

Table full
  A window request that must wait when no entry is free falls back to the squash and wait of
  the window: ``wait_q`` in the front stops window issue until an MSHR, a write-back entry, a
  merge-buffer entry or a wait-table entry is freed, and the oldest window request is then
  replayed. Replays of the table are never held by this wait. A replay that must wait again
  never needs a new entry.

Ordering argument
  Requests to one line reach S3 first in arrival order (window), and then either commit, park
  or squash. A commit happens only when no older request of the line is parked (a replay has no
  older entry of its line by ``dep``; a window request with a match parks). Parked requests of
  the line commit in arrival order (``dep``), and a window request of the line behind a parked
  one cannot commit before it (it parks or, with the table full, holds). Hence the commits of a
  line, which are its ordering points (hit, MSHR merge, allocation, write-back push, exclusive
  decision), happen in arrival order. The set hazard continues to protect what a commit reads
  (tags, MSHR and write-back lookups) against older operations still in S4 to S6.

Deadlock argument
  A parked request depends only on events produced outside the request path: a FILL needs only
  the memory side, room in the response queue (drained by the requesters, whose front ends
  reserve their response slots) and, for an error with pending write bytes, a write-back entry
  (drained by the memory side); a write-back entry is freed by the memory side or by an MRSP,
  which has priority over requests; a merge-buffer entry drains in a cycle whose S4 does not use
  the array, which the forced bubble at S1 guarantees. The dependency chains of ``dep`` point
  from younger to older entries, so they have no cycle and each chain's oldest entry waits for a
  real event. The window depends on the table (a free entry, or the commit of the parked
  requests of its line) and on the same events; the table never depends on the window, since
  replays go ahead of window requests and ignore its wait. Every wait therefore ends.

Bounded waits (assertions)
  ``a_wait_bounded`` in ``axl_bank_wait``: an entry is freed within 200,000 cycles of its park.
  ``a_fill_head_bounded`` in ``axl_bank``: the head of the fill queue is popped within 100,000
  cycles. Both bounds are far beyond any wait of the tests (a refill round trip with the
  100-cycle memory model is about 110 cycles, a full MSHR file of 16 refills behind one manager
  port a few hundred), so only an event that never comes trips them.

Wait table occupancy
  Measured on Controller with the plusarg ``+axl_wait_stats`` (cycles after reset spent with
  0, 1, ... valid entries, printed by ``axl_bank_wait`` at the end of the run), the testbench
  binary of ``make BUILD=<b> <b>/test/controller/obj/Vaxl_tb_top`` run by hand through
  ``dv/scripts/run_test.sh`` with ``+test=NAME`` and the seed. Before: the RTL before the depth
  change with the same count added, a 2-entry table (``wait_depth`` was 2 below 8 MSHRs), a
  4-entry merge buffer, one atomic miss, the line-wide S6. After: this RTL, 4 entries.
  The runs take other cycle counts after the change, so the fractions are of each run's own
  cycles.

  .. list-table::
     :header-rows: 1

     * - Run (Controller)
       - Before: cycles, full (2 of 2)
       - After: cycles, full (4 of 4), 3 or more
     * - ``random`` seed 1
       - 21,817; 14,068 (64.5%)
       - 20,999; 8,777 (41.8%), 15,128 (72.0%)
     * - ``random`` seed 2
       - 20,556; 13,209 (64.3%)
       - 19,842; 7,613 (38.4%), 13,503 (68.1%)
     * - ``wr_park`` seed 1
       - 16,815; 10,433 (62.0%)
       - 17,418; 10,632 (61.0%), 11,759 (67.5%)
     * - ``wr_park`` seed 2
       - 15,519; 9,513 (61.3%)
       - 15,046; 8,623 (57.3%), 9,698 (64.5%)
     * - ``perf_hit_under_miss`` seed 1
       - 7,425; 3,639 (49.0%)
       - 7,108; 2,339 (32.9%), 3,580 (50.4%)
     * - ``perf_miss_bw_dirty`` seed 1
       - 19,459; 17,845 (91.7%)
       - 19,313; 15,888 (82.3%), 16,920 (87.6%)

  The table is still full for a third to four fifths of these runs: they are built to send more
  misses than the four MSHRs take (``wr_park``, ``perf_miss_bw_dirty``) or park by design, and a
  parked miss waits for an MSHR whatever the table size. A fifth entry would hold a fifth
  request that waits for one of the same four installs. The hit bandwidth under misses rose
  from 0.787 to 0.834 (architecture, "Throughput arguments"); the dirty miss bandwidth stayed
  0.272, the four MSHRs' limit. Gateway's occupancy was not measured.

Write data store
----------------

Only writes, atomics and scratchpad writes carry data (``wdata``, 512 bits; ``wstrb``, 64;
``amo_cmp``, 64), and the data is used only at S4 (MSHR allocation and write merge) and S5
(merge-buffer merge, write-around push, atomic operands). The bank therefore keeps it out of the
request records: ``axl_bank_wds`` holds it in one two-port RAM (``axl_ram_2p``, one write and
one read port) of ``NumWds`` words of ``{wdata, wstrb, amo_cmp}`` (640 bits), and the records of
the window, the pipeline, the wait table and the replays carry only its index.

Request record (``axl_bk_req_t``, ``axl_bank_pkg``)
  The request's command, ``axl_pkg::axl_req_cmd_t`` (declared once, for the front end, the
  crossbar and the bank): every field of ``axl_req_t`` except ``wdata``, ``wstrb`` and
  ``amo_cmp``, with the same names, plus ``wd`` (the store entry, ``WdsIdxW`` = 4 bits at
  record width) and ``full_line`` (the AND of the 64 strobes; the S3 decision's full-line
  test), which the bank fills in at acceptance (the requesters and the crossbar leave them
  zero). 101 bits against 736. ``bk_req()`` builds it with ``axl_pkg::req_cmd``; an elaboration
  check in ``axl_bank`` ties its width to ``axl_req_t``'s, so a field added to one record and
  not to the other stops the build. The store word ``axl_bk_wd_t`` is ``axl_pkg::axl_req_data_t``. Used by the request window, the operation record
  (``axl_bk_op_t.req``), the wait table and ``axl_bank_ctl``.

Allocation
  A request with data (``bk_has_data``: WRITE, ATOMIC, SPM_WRITE) is given the lowest free
  entry (a free-entry vector of ``NumWds`` flops and ``axl_prio_enc``) at the edge at which
  ``req_i`` is accepted, and its data is written into the RAM at that edge (write address from
  the encoder on flops, write data from ``req_i``). The index goes into the record, so the
  window entry, a bypass issue of ``req_i`` in the same cycle, and every later copy of the
  request (S2 to S5, wait table, replays) carry it. Requests without data carry the encoder's
  index too, but take no entry and their index is never used.

Read
  The RAM is read at S3 with the ``wd`` of the S3 operation when it is a request with data, so
  that the data is on the RAM output in the S4 cycle (the MSHR's allocation and write-merge
  inputs). The write of an entry lands at least two cycles before the request's S3 (a request
  issued by bypass in its acceptance cycle reaches S3 two cycles later), and an entry is never
  written while it is held, so the read never meets a write of its own entry. A request in S4
  that committed at S3 with data loads the S5 data register (``axl_cg_reg``, 640 bits, one
  clock gate) from the RAM output; S5 reads its data from there. A CRIT that enters S4 from S1
  carries no data and reads none.

Release
  An entry is freed when its request leaves S5 after committing at S3 (performed or answered,
  including an error answer): a flag set by the commit of a request with data follows the
  request through S4 and S5 and frees ``wd`` at the end of S5. A squash or a park frees nothing:
  the request is still in the window or the wait table with its index. An atomic miss whose
  allocation goes on to S4 while the atomic parks (``keep``) did not commit and frees nothing
  either; its replay does.

Size
  ``NumWds = wds_depth(Cfg) = WinDepth + 2 + wait_depth(Cfg)``: 14 on Gateway and the smoke
  point, 10 on Controller. At any time a taken entry belongs to exactly one request in
  one of these places: the window (at most ``WinDepth`` requests; a request in S2 or S3 that
  came from the window is still in it), S4 or S5 (committed, out of the window and the table;
  at most two), or the wait table (at most ``wait_depth`` entries; a replay in S2 or S3 is still
  in it, a parked atomic whose allocation is in S4 or S5 is counted once, in the table). A
  request is accepted only when the window holds at most ``WinDepth - 1`` requests, so at most
  ``WinDepth + 1 + wait_depth`` entries are taken and one is free. ``req_ready_o`` therefore
  does not depend on the store, and the store never lowers throughput. Assertion
  ``a_alloc_empty`` (``axl_bank_wds``): no request with data is accepted while no entry is free;
  ``a_free_held`` and ``a_read_held``: only a taken entry is freed, and the request in S3 reads
  only a taken entry.

Cost and placement
  With ``AXL_ASAP7`` the RAM is always on the platform's two-port macros (``FlopMaxBits`` 0):
  14 ``fakeregfile_32x46`` (the 640-bit word in 14 columns of 46 bits, one macro row of 32
  words) in every shipped configuration. In simulation it is the flop model of ``axl_ram_2p``.
  The flops removed per bank on Gateway: 635 bits in each of the 4 window entries, the 8
  wait-table entries and the 4 stage registers S2 to S5 (10,160), and the 34-bit line copy of
  each wait-table entry (272); added: the S5 data register (640, clock-gated) and the 14 free
  bits.

Timing
  The RAM's write address comes from the free-entry encoder (flops, 4 levels), its write data
  and enable from ``req_i`` (the crossbar's output register, which also feeds the window). The
  read address is a field of the S3 record (a flop). At S4 the MSHR's allocation and merge
  inputs start at the macro's read data (access time 218 ps at the slow corner) instead of a
  record flop; the S5 data register takes the read data without logic.

Cycle behaviour
  The store changes no issue, ready or stage timing. The Gateway performance tests
  (``perf_miss_bw``, ``perf_miss_bw_dirty``, ``perf_hit_under_miss``, ``perf_prefetch``,
  ``perf_hit_bw``, ``perf_miss_latency``, ``perf_atomic``, seed 1) were run on the Gateway
  test binary of the RTL just before the store and of the RTL with it, with ``+axl_ram_zero``
  added to the plusargs of ``make test``: every figure is the same on both. Without that
  plusarg the figures differ between the two RTLs (``perf_miss_bw`` 0.917 before, 0.953 with
  the store), because each RAM model's random initial fill draws from the simulator's random
  numbers and the store adds a RAM, which changes the stimulus of the random tests.

Measured
  ``make synth-units SYNTH_UNITS=bank NUM_CORES=2`` (Gateway bank 0, the flow of "Timing"
  below), on the RTL with the store and with ``axl_bank_evt``/``axl_bank_s5`` split out:
  229,439 cells, 34,753 flops, 47 macros (30 ``fakeram7_2048x39``, 3 ``fakeram7_256x256``,
  14 ``fakeregfile_32x46``), standard-cell area 30,948 um2, macro area 110,026 um2; setup WNS
  -126.0 ps (1,330 failing endpoints), worst path from the S3 tag word
  (``u_tag.s3_word_q``) through the tag decode and the S3 decision into the wait table's
  ``ready_q`` (33 of 40 cells logic); S3 decision into ``s4_dec_q`` -80.0 ps; S6 atomic
  +290.0 ps; S4 tag write +689.9 ps; hold WNS -1.5 ps (the tag write register into the tag
  macros, as below). The same target on the RTL just before the store (same day, same
  machine) outlasted the script's 2,400 s synthesis limit on the loaded machine and gave no
  figures, so the change of the S3 paths against the table under "Timing" (an older RTL,
  before the landed-word read) is not attributed: the store adds no logic to the S3 decision
  (its full-line test now reads a record bit instead of a 64-input AND). In this run the flow mapped the platform's
  clock-gate cell to a plain wire (its map file needs the ``OPENROAD_CLKGATE`` define, which
  the flow settings did not pass), so every ``axl_cg_reg`` was built as flops loading on every
  clock: the flop and cell counts hold, the clock gates (one per group) are missing, and the
  netlist does not hold its data; not a netlist to simulate.

Exclusive reservations
----------------------

``axl_bank_excl`` holds one entry ``{valid, line}`` per ``(port, slot)``: ``NumPorts * 8``
entries (32 on Gateway, 16 on Controller). It is read and written at S3 only (architecture,
"Exclusive accesses"): the entry ``(src, excl_slot)`` of the request in S3 is compared with its
line (one 32:1 mux of 34 bits and a 34-bit compare, in parallel with the tag decode), and the
commit of the request in S3 updates it. Timing: the commit (the last signal of S3) only loads
the two flags of a pending-update register, whose line and entry index load every cycle; the
table applies that update in the next cycle (the clear's 32 line compares run on registers),
and the S3 compare and the table's next state read the table with the pending update applied
(a forward of the pending line into the compared entry), so every decision still sees every
earlier commit.

- An exclusive READ that commits (hit, MSHR merge or allocation) sets its entry to its line and
  is answered ``rsp.exokay = 1``: directly (hit), or by the FILL or TGT of its MSHR, whose target
  record carries ``exokay``. An exclusive SPM_READ of a scratchpad way sets its entry the same
  way and is answered ``exokay`` directly; one answered DECERR (``req.way`` not in
  ``spm_ways``) sets nothing (the table's ``spm_ok`` input, a select of ``csr_i.spm_ways`` by
  the S3 record's way).
- A WRITE, an ATOMIC, an SPM_WRITE that commits, and an exclusive WRITE or SPM_WRITE that
  passes, clear every entry holding the line, from every port and slot.
- An exclusive WRITE or SPM_WRITE passes when its entry is valid and holds its line: it is
  performed as a write (hit, MSHR merge, allocation or write-around; a scratchpad write at its
  way) and acknowledged ``exokay = 1``. Otherwise S3 decides ERR_RSP with OKAY: no state change,
  no clear, acknowledged ``exokay = 0``; it is never merged, allocated, pushed or written
  around, and never waits for a resource.
- The line of a scratchpad request is the line of its window address (``req.addr``), as for a
  cacheable one; a scratchpad line maps to one bank (without the hash), so every access to it
  meets the same table.
- Exclusive operations are ``upd`` for the set hazard. A parked exclusive is decided at the
  S3 pass of its replay, in its line's order.

One request commits per cycle, so every decision sees every earlier one; after a write of a line
has committed no entry holds that line, so of competing exclusive writes at most one passes
(``a_no_resv_after_write``). The bank has no write observation output; ``obs_wr_valid`` and
``obs_wr_line`` (writes ordered at S5) are observation points only.

Atomics
-------

The bank is the atomic unit (``axl_amo`` holds its S6 stage and the atomic miss table). Its S6
payload is what the 8-byte ALU needs and where its result goes: the old 64-bit word of the
address, the operand word, the compare value, the operation, size, byte offset and endianness,
the word index, the way and the line address (the last for the forwarding check at S3): 243 bits
on every configuration, one clock-gated register group loaded by an atomic hit in S5. No line is
held at S6. The front end sends one ATOMIC
request per AXI atomic with the exact address, ``amo_op``, ``amo_size`` (log2 of the operand
bytes, 1 to 8 bytes), ``amo_ret``, the operand (the swap value for AtomicCompare) in ``wdata`` at
the lanes of the address, and the compare value in ``amo_cmp`` at its lanes of the 64-bit word.
Every atomic is answered with the old line (the front end takes the bytes at the address when
``amo_ret``); AtomicStore is answered the same way and the front end uses the response only as
the acknowledgement.

Hit
  S3 decides AMO; S4 reads the line (the dirty bit is set if it was clear); S5 decodes and
  corrects it, or takes it from the merge buffer, answers with it (SLVERR when its
  operand word is uncorrectable or poisoned), writes that line into the merge buffer (the entry
  of its ``{set, way}``, else a free one reserved at S3, with the flags of its uncorrectable
  words) and registers the 64-bit word of the address and the operands. S6 runs
  ``axl_amo_alu`` on that word (add, clear, exclusive or, set, signed and unsigned maximum and
  minimum, swap, compare and swap; carries stop at the operand's top byte) and writes the new word
  into that entry at the end of S6, a word write that leaves the entry's other words and its
  poison flags (the operand word is clean). An atomic whose operand word is uncorrectable or
  poisoned writes nothing, neither at S5 nor at S6. The result is therefore in the merge buffer
  before any younger operation to the line reads it at S5.
Lock
  The atomic is ``upd`` while it is in S4, S5 and S6, so every younger operation on its set is
  squashed until the result is in the merge buffer: no other access sees the old line after
  the atomic has read it, nor the line before the result is written.
Miss
  An atomic that misses allocates an MSHR without a target; the allocation goes on to S4 while
  the atomic itself is parked in the wait table (reason: the install of its line). The FILL at
  S4 ends the wait, the atomic is replayed and runs as a hit. If the refill failed, the wait
  table entry keeps the response and the replayed atomic is answered with it, without
  allocating again (with the table full, the atomic waits in the window and ``axl_amo`` keeps
  the response in the miss table). An atomic that finds an MSHR of its line parks until its
  install.
Atomic miss table
  ``amo_miss_depth(Cfg)`` entries ``{pend, err, line, resp}`` (``axl_bank_pkg``): a quarter of
  the MSHRs, at least two: 4 on Gateway, 2 on Controller and the smoke point. An atomic miss
  allocates an MSHR and the lowest free entry (``pend``); the FILL of its line clears ``pend``
  and, for a failed refill, sets ``err`` with the response, which any atomic of that line then
  finds at S3 (``err_hit``) and is answered with; the commit of an atomic of the line clears
  ``err``. An entry is free when neither bit is set. At most one entry holds a line: an atomic
  allocates only when its line has no MSHR, and one that finds ``err`` for its line answers
  without allocating. With every entry taken (an allocation in S4 counts), another atomic miss
  parks without allocating until an entry is free (wake-up reason ``amo``), not at every FILL.
  Atomic misses to different lines therefore overlap up to the table size; to one line they
  wait for its install as before. Sizing: an atomic miss takes an MSHR for a refill round trip
  like a read miss and adds only the answer's write at S5 and S6; a quarter of the MSHRs leaves
  the rest to reads (beside the MSHRs a prefetch leaves free, ``pf.rst``), and two entries on
  the small configurations let two ports' atomic misses overlap. Ordering is unchanged: the
  atomics of one line still commit at S3 in arrival order (window and wait-table order), and the
  lock of S4 to S6 is per hit as before.

Back-to-back atomics to one line (forwarding)
  A second atomic to the same line would normally meet the first one's set hazard at S3 and
  pay a replay of three cycles. Two measures avoid it. At S1 an atomic is held for one cycle
  while an atomic is in S2, so that it reaches S3 when the first one is in S5 (the hold is for
  an atomic of any set: two atomics in consecutive stages would write the merge buffer in one
  cycle, the younger one's line at S5 and the older one's word at S6; S3 squashes an atomic
  while an atomic is in S4, which the hold makes rare).
  At S3 an atomic is not squashed for an atomic hit on its own line in S5 or S6: that atomic's
  result is written into the merge buffer at the end of its S6, which is the cycle of the second
  atomic's S4, and the second atomic reads the line at its S5 from the merge buffer. The
  forwarding path is therefore S6 (ALU result word) into the merge-buffer entry that the first
  atomic's S5 wrote, read at S5 by the next atomic: no array round trip and no replay. The S4 stage is never exempt, since the first
  atomic's result does not exist yet when the second one would read it at S5. The second
  atomic's tag read at S1 predates the first one's dirty-bit write at S4; its word takes that
  write at S2 (set-word forwarding), so it finds the line dirty and writes no tag. A write
  merge (WR_HIT, SPM_WRITE) decided at S3 while an atomic is in S4 is squashed: both would
  write the merge buffer in the same cycle.

  Cycle diagram, atomics A1, A2, A3 to one clean line (``h``: held at S1; ``mb``: the merge
  buffer holds the result written at the end of the cycle marked ``w``; ``t``: A1's dirty-bit
  tag write, made at S4 and landing from the tag write register in the next cycle, ``L``; ``f``:
  A3's tag read in that cycle, taken from the landed-word register at S2):

  ::

     cycle   0    1    2    3    4    5    6    7    8
     A1      S1   S2   S3   S4t  S5L  S6w
     A2           S1h  S1   S2   S3   S4   S5   S6w
     A3                     S1h  S1f  S2   S3   S4   S5   S6w
                                           ^ cycle 6: A2 reads A1's result (mb) at S5
                                 ^ cycle 4: A2 at S3 with A1 in S5, not squashed; A1's tag
                                   write lands, A3 (same set) issues and reads the landed word

  One atomic passes S3 every two cycles and one is answered every two cycles. The bank thus
  sustains one atomic per two cycles to one line, within the specification's one per four
  cycles for 64 AtomicLoad-adds to one address, measured at the top level (front end and
  crossbar included). On a clean line the first atomic sets the dirty bit: its tag write lands
  in cycle 4, the third atomic's issue cycle. The third atomic is of the landing write's set,
  so it issues in that cycle and takes the landed word (see "Tag array"); a request of another
  set would wait a cycle. The bank unit benches' burst check (16 atomics to one line answered
  within 30 cycles from the first answer to the last) measures 30 cycles on
  ``unit/tb_axl_bank_gw``, ``unit/tb_axl_bank_ctl`` and ``unit/tb_axl_bank_smoke``, seeds 1
  and 2 (``make BUILD=... COVERAGE=0 .../test/unit/tb_axl_bank_<cfg>.<seed>.res``). While a
  FILL waits only for the landing write, the request is held as well (see "Tag array"), and
  the burst loses that cycle.

Write merge buffer
------------------

``wmb_depth(Cfg)`` entries (``axl_bank_pkg``) of ``{valid, set, way, poison, line data}``, one
per ``{set, way}``: 4 on Gateway and the smoke point, 3 on Controller. Lookup and drop are at the
S5 address; one write per cycle, at its own address: a line at S5 (the merge of a write hit, the
line of an atomic hit, or a corrected line, which yields to an S6 word and is skipped unless two
entries are left beyond the one reserved by S4: the S3 check of the same cycle does not count
it, so one is kept for a write that S3 admits then), or the result word of the S6 atomic into the entry
its S5 wrote (a word write: one 64-bit word of the entry is loaded, its other words and its
poison flags stay). S3 keeps the two apart: a write merge or an atomic decided at S3 while an
atomic is in S4 is squashed (and S1 holds an atomic behind an atomic in S2, so the atomic case
does not arise in a stream).

Size argument. The S3 check reserves an entry for each line write in S4 and S5; the entry an
atomic writes at S5 is already counted when its word is written at S6. Three entries let one
atomic per two cycles pass S3 to one line (the previous result, held until a drain, is the entry
of the same line) and a write hit pass while an older result waits for its drain. Entries drain
only in cycles whose S4 does not use the array, and every write hit other than a full-line
write reads the array at S4, so a stream of partial write hits is bounded by the array at one
per two cycles whatever the depth (a full-line write hit leaves its S4 cycle to a drain); the
buffer only absorbs bursts. A fourth entry covers a burst of write hits from more than two ports
arriving in consecutive cycles (``NumPorts > 2``); with two ports (Controller) three entries
cover the writes of both. Controller thereby stores 528 flops fewer.

A write hit at S5 merges its bytes into the line (entry of the same ``{set, way}`` if any,
else the array data just read and corrected) and stores the result; it is acknowledged then. Reads,
victims, cleans and fill targets at S5 take the line from a matching entry instead of the array.
An eviction (ALLOC) or an invalidation drops the entry of its ``{set, way}``. An entry drains
(encode, data array write) at S4 in a cycle whose operation does not use the array. The drain is
planned a cycle ahead, with the data array's registered port: when the operation entering S4
(decided at S3) will not use the array and no sweep runs, the lowest entry that is neither
drained nor dropped in this cycle is chosen, its index registered in the merge buffer and its
``{set, way}`` in the array's address register; it drains in the next cycle with the entry's
content of that cycle. A drain and a merge into the same entry in one cycle keep the entry, with
the merged data; a drop in the drain cycle removes it (the array gets the line as it was), as
before. The S3 check
reserves an entry for every line write in S4 and S5 (merges, atomics); a corrected line takes one
only if one is left. ``poison`` has one flag per 64-bit word: the S5 merge sets it for the words of the line it
merged into that were uncorrectable or poisoned, unless the write is a full-line write, which
replaces the line and clears every flag (a write of a whole word leaves its flag); an atomic's
line carries the flags of the line it read and its result word leaves them (its own operand word
is clean, or it writes nothing); a corrected line carries the flags of its uncorrectable
words. A drain (and a FILL install, with the
fill's poisoned words) encodes each word on its own and stores every flagged word with the
poison mark, so the array holds exactly the poisoned words of the entry (see "Errors").

Storage: each entry's ``{set, way, poison}`` is one clock-gated register group (``axl_cg_reg``)
loaded by a line write of that entry, and each of its eight 64-bit words is another, loaded by a
line write or by a word write of that word (nine clock gates per entry), so neither the line nor
the word write needs an enable multiplexer; the write data is the line, or the result word
repeated in every word position (wiring, no shifter). The valid bits are reset flops.

MSHR file (``axl_mshr``)
------------------------

``NumMshr`` entries. Entry fields: ``valid``; ``line`` (34 bits); ``way`` (reserved victim way);
``crit`` (byte offset of the primary request, for the critical-word-first refill); ``qos`` and
``prot`` (AxQOS and AxPROT of the allocating request, sent as ``refill_o.qos`` and
``refill_o.prot``); ``part``,
``pf_hint``; ``pf`` (opened by a prefetch); ``need_refill`` (0 for a full-line write);
``sent`` (refill handed to the memory side); ``install`` (install issued for an entry without
refill); ``full`` (a full-line write allocated the entry or merged into it: the install clears
the refill's poison, see "Errors"); ``wb_wait`` (one bit per write-back entry of the same line not yet handed over);
``pend_data`` (512, the line buffer) and ``pend_mask`` (64): merged write bytes and the refill
beats, the write bytes winning over the beats; ``arrived`` (``WordsPerLine`` = 8 bits: words of
the refill written), ``poison`` (8 bits: RUSER flag of each arrived word), ``rresp`` (response of
the beats so far); ``need`` (8 bits: the words the primary read needs, from
``req.need_words``, all ones when the request carries zero), ``crit_want`` (the primary target is
a read and the entry needs a refill), ``crit_sent`` (its CRIT was issued); targets: up to five (primary plus four secondary), each ``{kind read/prefetch, src, tag}``, with
a count; writes and atomics take no target (an atomic is replayed from the request window).

- Lookup at S2: line compare with every valid entry in parallel, and a mask of the ways reserved
  by entries of the same set; registered. At most one entry matches a line (assertion).
- Allocation at S4 into the lowest free entry (``axl_prio_enc``). The S3 check requires a free
  entry for the allocation in S4 and for its own.
- Refill: an entry with ``need_refill``, not ``sent`` and no ``wb_wait`` bit requests; a
  round-robin arbiter loads the refill output register (``refill_valid_o``), ``sent`` is set at
  the load. An allocation that needs a refill, waits for no write-back and finds no other entry
  requesting and the register free loads the register itself at its S4 edge (``sent`` set with
  the allocation), one cycle earlier than through the arbiter. ``refill_o.addr`` is the line with
  the primary request's byte offset.
- ``wb_wait`` bits clear when the write-back buffer hands that entry to the memory side; the
  refill is therefore never issued before the write-back of the same line.
- Refill beats: ``fill_beat_i`` (``axl_fill_beat_t``, architecture "Unit boundaries"; no ready,
  at most one per cycle) is written into the beat RAM of ``pend_data`` (entry
  ``fill_beat_i.mshr``, its beat position); the bytes in ``pend_mask`` are read from the write
  RAM instead (see "Storage" below), so merged bytes win over the memory's in either order. The beat's words are set in ``arrived`` with their
  RUSER flags in ``poison``, and ``rresp`` takes the beat's merged response. With ``last`` the
  entry's index and response enter the fill queue (``axl_fifo`` of ``{mshr, resp}``, depth
  ``NumMshr``: one refill per entry, so it never fills; assertion ``a_fillq_overflow``).
- Critical beat first (CRIT): an entry with ``crit_want``, without ``crit_sent`` and with every
  ``need`` word in ``arrived``, or with the missing ``need`` words all in the refill beat of this
  cycle, requests a CRIT (so in the cycle of the completing beat, which is written into
  ``pend_data`` at the same edge as the CRIT issue); the lowest such entry (``axl_prio_enc``) is
  issued at S1 after TGT and ahead of FILL, and ``crit_sent`` is set. With S3 empty the CRIT
  enters S4 at the issue edge and reads the entry in the next cycle, else it reads it three
  cycles after issue; the beat is in ``pend_data`` and ``arrived`` either way. A CRIT that
  enters S4 early passes the operations in S2: it changes no state they read (its decision is
  empty, it merges and installs nothing), the FILL of its own MSHR is held at S1 until the CRIT
  is issued, and the responses of different operations are ordered by the front end's reorder
  buffer, not by the bank. At S4 the CRIT reads the entry (``pend_data``, ``poison`` of the needed
  words, ``rresp``, primary target) and at S5 answers the primary read with that line (words
  outside ``need`` are undefined), the poison flags of the needed words and ``rresp``; an error
  response carries no data. A primary read has no merged write bytes (writes merge only into an
  MSHR without read target), so the needed words are the memory's. The head of the fill queue is
  not issued while its entry still owes a CRIT, so the CRIT precedes the FILL of its entry at
  every stage.
- Fill: the head of the fill queue is issued as FILL at S1 (one FILL in S2 to S4 at a time); at
  S4 the entry is read, the line of ``pend_data`` is installed (tag ``{valid, dirty =
  |pend_mask, prefetched = pf, part}``) with the ``poison`` flags of the arrived words, none
  when ``full`` is set, the entry is released and the queue popped. Secondary targets go to
  the fill target sequencer, which issues one TGT per cycle with the highest priority at S1;
  each reads the installed line at S4 and answers at S5. The primary target is answered by the
  FILL itself at S5 unless a CRIT answered it (always so for a primary read; the FILL answers a
  primary prefetch). A write primary has no target (it was acknowledged at allocation).
- A refill whose error response arrives on a beat after the CRIT's needed words answers the
  primary read OKAY with the memory's words (the error of a later beat does not concern them);
  the FILL then answers every secondary target with the error and installs nothing. The DRAM
  model of the test bench answers every beat of a failing burst with the same response.
- Fill error (``resp`` not OKAY): the line is not installed (the way stays invalid), every
  target gets the response without data, and pending write bytes are pushed to the write-back
  buffer with their mask, so that an acknowledged write still reaches memory. Only such a FILL
  needs a write-back entry: at S3 a FILL with an error whose MSHR holds pending bytes (or
  receives them from the write merging at S4) checks for an entry beyond those reserved by S4
  and S5, as every other push does; without one it does not go on to S4 (nothing has changed
  yet, the fill queue is popped only at S4) and is issued again. A FILL without pending bytes
  never waits for the write-back buffer.
- ``mshr_free_o``: free entries.

Storage. The fields loaded at the allocation (``line``, ``way``, ``crit``, ``part``, ``need``,
``pf``, ``qos``, ``prot``) are one clock-gated register group per entry (``axl_cg_reg``), and so
is each target slot; the control bits (``valid``, ``sent``, ``wb_wait``, ``arrived``, counts,
``pend_mask``) are reset flops. The line buffer ``pend_data`` is held in two RAMs of ``NumMshr``
lines with byte write enables (``axl_ram_2p_be``, on the platform's fakeregfile macros at every
size with ``AXL_ASAP7``, whose per-bit ``wmask_in`` takes the byte enables), split by source so
that both writes of a cycle find a write port:

- the write RAM takes the S4 write (allocation or merge, never both in a cycle:
  ``a_alloc_and_merge``) under its strobes;
- the beat RAM takes each refill beat at its position (the bytes of that beat).

``pend_mask`` records the bytes written by S4. The line read for S4 takes the bytes of ``pend_mask``
from the write RAM and every other byte from the beat RAM, so the byte rules above hold: merged
bytes win over the memory's in either order, and a beat needs no mask. Both RAMs are read in the
cycle before S4: at the entry of the FILL or CRIT in S3 (``rd_s3_i``, ``rd_s3_idx_i`` from the S3
record), or, with S3 empty, at the entry of the CRIT that the MSHR file offers (``crit_idx_o``), the
one that S1 may issue straight into S4. A write of the entry being read in the read cycle is not in
the read data (a RAM read returns the old word): a write merging at S4 while the FILL of its entry
is in S3, or the refill beat that completes a CRIT's words in the cycle the CRIT is issued into S4.
One bypass register per RAM (``axl_cg_reg``: the S4 write's line and strobes, 576 flops; the beat
and its position, ``MemDataW`` + 3 flops; a valid flop each) holds that write for the S4 cycle,
where it takes precedence over the RAM's word on its bytes. Per bank on Gateway this replaces 8,192
flops, 1,024 clock gates and a 16:1 x 512-bit select with two 16 x 512 RAMs (12
``fakeregfile_32x46`` each), 709 flops and a three-input byte select (counted from the RTL); on
Controller the two 4 x 512 RAMs take 12 macros each.

Replacement (``axl_repl``)
--------------------------

Tree pseudo-LRU, ``Ways - 1`` bits per set; a bit points to the less recently used half.
Candidate ways: ``csr_i.part_ways[part] & ~csr_i.spm_ways``; if that is empty, every way not in
``spm_ways``; minus the ways reserved by an MSHR of the set. Among candidates an invalid way is
taken first (lowest index; a way with an uncorrectable tag error counts as invalid); otherwise
the tree is walked from the root, taking at each node the pointed half if it holds a candidate,
else the other half. No candidate: squash and wait. No allowed way at all (every way is
scratchpad): the request is answered SLVERR. Updates on a hit (way) and on an install (way)
make the way most recently used. The update at S4 applies to the set's current state: the
state read at S1 takes, at S2 and S3, every newer update of its set (the previous cycle's update,
held in a register, and the update of the cycle), so accesses to one set in consecutive cycles
all count.

Storage: ``axl_ram_2p`` arrays of at most 4,096 bits (the high set bits select the array; the
bank1m test configuration has four of 256 x 15). With ``AXL_ASAP7`` an array of more than 1,024
bits goes onto fakeregfile macros (``FlopMaxBits`` 1,024): Gateway's 256 x 15 bits take two
fakeregfile_128x64 (the wrapper's choice of least footprint). Controller's 64 x 3 bits (192) and
the smoke point's 64 x 7 (448) stay in flops: the smallest macro of 128 words or more is about
465 square micrometres with its halo, more than a few hundred flops with their write enables
and read multiplexer. The forwarding above relies on a read of the word written at the same
edge returning the old word, which the macro model does and the platform's views do not state
(``axl_ram_2p_asap7``).

Write-back buffer (``axl_wbuf``)
--------------------------------

Two kinds of storage. ``NumWb`` data entries ``{valid, handed, line, data, strb, poison}`` (the
specification's eight dirty victims per bank on Gateway) hold a line from its push until it is
handed to the memory-side manager. ``NumOut = cfg_wb_out(Cfg) = max(NumMshr, NumWb)``
acknowledgement records ``{valid, handed, line, dep, rsp, acked, tag, op, resp}`` (16 on Gateway,
8 at the smoke point, 4 on Controller) follow the write-back from its push to the write's B. The
record index is ``wb_o.wb``, the downstream AWID below the bank index, and ``wb_ack_i.wb`` names
it. Only the records, not the data, wait for the write response: with 100 cycles of memory latency
a write-back takes about 110 cycles from hand-over to its acknowledgement, and with every victim
dirty a bank evicts one line per refill, so a bank needs about as many write-backs in flight as
refills (its MSHRs). Holding the data that long would limit each bank to ``NumWb`` write-backs per
round trip (8 / 110 lines per cycle, 0.29 beats per cycle per bank on Gateway, so 0.58 per manager
port, below the miss bandwidth target), whereas the data is needed only until the manager has taken
it into its line buffer. Test ``gateway/perf_miss_bw_dirty`` measures the result (figures in
``mem_mgr.rst``, "Throughput").

Push at S5 by a dirty victim (strobes all ones), a non-allocating write (its strobes), a clean
(``rsp`` set, with the clean's tag and operation), or the pending bytes of an MSHR whose fill
failed: the lowest free data entry and the lowest free record (two ``axl_prio_enc``).
``free_cnt_o`` is the smaller of the free data entries and the free records; the S3 check reserves
one of each for every push in S4 and S5. A FIFO of ``{record, data entry}`` (depth ``NumWb``) gives
the hand-over order. Its head moves into an output stage (``{record, data entry}`` flops) when the
stage is empty or hands over in that cycle, and the data entry is read at that move; with the
FIFO empty a push enters the stage directly. The stage is handed to ``wb_valid_o``/``wb_o`` once
every older record of the same line (``dep``, captured at the push) has been acknowledged, so
that two write-backs of one line never overlap downstream. ``wb_o``'s data, strobes and poison
come from the RAM's output register (or, for a push that entered the stage directly, from a
bypass register loaded at the push, since the RAM returns a word two cycles after its write),
or with the data in flops from the entry named by the stage; the line from the entry's line
register. The select between the RAM and the bypass register is control state, reset to the RAM;
the bypass register is datapath, loaded only at such a push. A push can be handed over in the next cycle and a stream of write-backs leaves at one
per cycle, the same cycles as with the payload selected from flops. The wb handshake
marks the record ``handed`` and the data entry ``handed``; the data entry is free one cycle later.
That cycle matters: the S3 lookup vector of a miss reaches the MSHR's ``wb_wait`` at S4 through
``pend_o``, and an entry handed over while the miss was in S3 must not hold a new line when the
miss is in S4, so ``wb_wait`` never names an entry that was taken again. ``wb_ack_valid_i`` frees
the record, except a clean's record: that one becomes ``acked`` and stays taken until S1 issues
its MRSP, the lowest acked record first; the MRSP frees it. An acked record is not a dependency of
a later push of its line. Keeping the record until the response is issued bounds the responses
owed by the bank to ``NumOut`` without a separate queue. An acknowledgement with SLVERR or DECERR
raises ``AXL_ERR_MEM_WRITE`` with the record's line.

Lookup at S2, registered for S3: ``lk_match``, the data entries of the line not handed over (and not
handed in the S2 cycle), for the MSHR's ``wb_wait``; ``pend_o`` (entries not handed) and
``handover_o`` (entry handed in this cycle) are per data entry too. After its hand-over the line is
matched by the manager's tracking table, which orders the refill after the write's B. ``lk_busy``:
whether a record of the line is not yet acknowledged (a clean of an absent line waits for it).
``resp`` keeps the acknowledgement's response of a clean's record for its MRSP. SYNC: one register
``{sync, mask, tag, resp}``; the SYNC's S5 sets ``mask`` to the valid records not yet acknowledged,
each acknowledgement clears its bit (and keeps the first error response), and when ``mask`` is
empty the SYNC's response is owed, issued as an MRSP after those of acknowledged cleans; its issue
frees the register. ``free_evt_o`` (wake-up of parked requests) pulses when a data entry, a record
or the SYNC register is freed. A request that needs an entry when the buffer is full parks; the
buffer drains independently of the pipeline, so it always makes progress.

Data store: ``{poison, strb, data}`` of an entry is 584 bits. On every configuration the
``NumWb`` entries are an ``axl_ram_2p`` of ``NumWb`` words, written at the push and read at the
output stage's move, with ``FlopMaxBits`` 0: with ``AXL_ASAP7`` it is 13 fakeregfile_32x46
macros per bank (the wrapper's choice of least footprint; Gateway uses 8 of their 32 words,
Controller 2, the smoke point 4), in simulation the wrapper's flop model, plus the bypass
register (584 clock-gated flops and a two-input select per bit). Controller and the smoke point
held their entries in clock-gated flops before (one group per entry and a ``NumWb``-to-1 select);
the macros replace 1,168 (Controller) and 2,336 (smoke) flops and the select per bank. Record
payloads (line, tag, operation) and the data entries' lines are clock-gated groups.

Hand-over cycles, measured: the Gateway test binary of ``make COVERAGE=0
<build>/test/gateway/perf_miss_bw_dirty.1.res`` run by hand with seed 1 and the plusarg
``+axl_ram_zero`` printed the same log, line for line, as the same run of the RTL before the data
moved onto the RAM wrapper (0.955 beats per cycle), and so did ``perf_miss_bw`` (0.936),
``perf_hit_under_miss`` (0.960) and ``perf_prefetch`` (92.3%). Without the plusarg the figures
differ (``perf_miss_bw_dirty`` 0.944 against 0.979 before, ``perf_miss_bw`` 0.930 against 0.917,
``perf_hit_under_miss`` 0.966 against 0.998): the wrapper's flop model fills the new array from
the simulator's random stream at time 0, which the tests' traffic generators draw from as well,
so the runs see other traffic.

Cost on Gateway, counted from the RTL (not synthesized): the 8 data entries on macros, the bypass
register, the 8 entries' lines in flops (34 bits each); 16 records of about 67 bits (line, a row of the 16 x 16 ``dep``
matrix, tag, operation, response, state and SYNC mask bits), about 1,100 flops; the lookup
compares 8 data-entry lines (``lk_match``) and 16 record lines (``lk_busy``, the push's ``dep``)
in parallel. ``make synth-units SYNTH_UNITS=bank NUM_CORES=2`` was run on the RTL with these
storage changes (write-back data, MSHR line buffer, merge buffer, atomic stage, replacement
state) and did not finish: the script's 40-minute limit stopped Yosys in ABC on a shared
machine (load about 25 on 8 cores), so no cell count, area or slack of this RTL exists yet.

Queues and backpressure
-----------------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Depth
     - Backpressure
   * - request window
     - 4
     - ``req_ready_o`` low when full or during the reset sweep
   * - wait table (``wait_depth``)
     - 8 / 8 / 4 (Gateway / smoke / Controller)
     - full: a window request that must wait holds the window
   * - write data store (``wds_depth``)
     - 14 / 14 / 10 (Gateway / smoke / Controller)
     - none needed: sized so that a request with data always finds an entry (see "Write data
       store")
   * - response queue (``axl_fifo``, ``RspDepth``)
     - 6 on every configuration: the four stages S2 to S5 that an answering operation may
       occupy after its S1, its own entry, and one for the cycle ``rsp_ready_i`` takes to stop
       S1 (the depth follows the pipeline, not the configuration)
     - S1 issues nothing that answers unless there is room for it and everything in S2 to S5;
       ``rsp_ready_i`` low therefore stops issue, never drops a response
   * - fill queue (``axl_fifo`` of ``{mshr, resp}``)
     - ``NumMshr``
     - none needed: one entry per MSHR at most, so refill beats are taken without a ready
   * - fill target sequencer
     - 4 targets
     - a FILL is issued only when it is empty
   * - write merge buffer (``wmb_depth``)
     - 4 / 4 / 3 (Gateway / smoke / Controller)
     - S3 squash and wait; forced bubble at S1 when nearly full
   * - atomic miss table (``amo_miss_depth``)
     - 4 / 2 / 2 (Gateway / smoke / Controller)
     - an atomic miss with every entry taken parks (wake-up reason ``amo``)
   * - MSHR file
     - ``NumMshr``
     - S3 squash and wait; ``mshr_free_o``
   * - write-back buffer
     - ``NumWb`` data entries, ``cfg_wb_out`` records
     - S3 squash and wait; ``wb_ready_i`` low holds the head; a record of a clean stays taken
       from its acknowledgement until its MRSP is issued
   * - refill output register
     - 1
     - ``refill_ready_i`` low holds it
   * - error record queue and output register
     - 4 + 1
     - none: a record that finds the queue full is dropped, the next one leaving has ``ovf``
   * - scrub step
     - 1
     - presented until issued at S1; at most one in the pipeline

No deadlock: CRIT and FILL have priority over requests at S1 and need only room in the response
queue (a FILL waits for the CRIT of its own MSHR, which needs nothing else)
(drained by the requester) and, for a FILL with an error and pending write bytes, a write-back
entry (drained by the memory side); refill beats are never refused; write-back and refill outputs depend on nothing in the pipeline;
a request waiting for a resource holds only its wait-table entry, or with the table full its
window entry (see "Wait table", deadlock argument). An atomic miss or a maintenance operation on a
line in flight waits for an install, which needs only the memory side and the FILL's own resources.
A clean's response waits for the acknowledgement of its write-back, which depends only on the memory
side, and then for an MRSP issue, which needs only room in the response queue and has priority over
requests; the write-back entry it holds is freed by that issue. Scrub steps take no resource and are
dropped, never held, at a hazard.

Ordering of requests to one line
--------------------------------

Requests of one line commit at S3 in arrival order (window, and the wait table's per-line order:
see "Wait table"). The primary read of an MSHR is answered by its CRIT, before the FILL; a
request merged into an MSHR is answered by the
FILL or a TGT, which are issued before any later request to the line can pass S3 (the FILL is a
set hazard, the TGT have priority at S1 and a FILL is issued only when the sequencer is empty).
Writes merge into an MSHR only while it has no read target, so a read answered at the fill or by
a CRIT sees exactly the writes that arrived before it (none, for a CRIT). A write younger than a
primary read waits for the install (it finds the MSHR with a read target), which follows the
CRIT.

Races
-----

Dirty victim in the write-back buffer while a new miss to the same line issues
  The victim is pushed at S5 of its eviction; the new miss either sees it in the S2 lookup or is
  squashed by the set hazard and looks again. The MSHR's ``wb_wait`` holds the refill until the
  write-back is handed over; the memory-side manager then orders the refill after the write's B.

Write merging into an MSHR whose fill is arriving
  A write older than the FILL merges at its S4, before the FILL reads the entry at its S4; a
  write younger than the FILL is squashed by the set hazard and becomes a write hit of the
  installed line. The beats are written into the MSHR's line buffer as they arrive, under the
  merged bytes' mask, so a write that merges before, between or after the beats (and in the
  same cycle as one) keeps its bytes.

Range clean overlapping live writes
  Cleans by address are requests and pass S3 in arrival order with the writes of every
  requester. A write ordered before the clean is in the line (array or merge buffer) when the
  clean reads it at S4/S5, and the line pushed to the write-back buffer contains it; a write
  after the clean makes the line dirty again. A clean of a line in flight waits for its install,
  so the bytes merged into the MSHR are written back too. The clean is answered only after the
  memory side has acknowledged its write-back, so when a range command completes every line it
  pushed is written in memory.

Ways moved to scratchpad while they hold dirty lines
  A way in ``spm_ways`` is never chosen as a victim, but lookups still compare every way, so
  lines left in it keep hitting until the drain (clean and invalidate by set and way) removes
  them. The bank checks only that a scratchpad access names a way of ``spm_ways`` (else
  DECERR); the register block's drain sequence makes sure that the way was emptied before.
  A clean and invalidate by set and way of a way with an MSHR reservation waits for the install
  and then writes the line back.

Uncorrectable error on a dirty victim during eviction
  The victim line is pushed as read (uncorrected words as stored) with ``wb.poison`` set for its
  uncorrectable words, and ``AXL_ERR_WB_UNCORR`` is raised; no requester is answered.

Errors
------

- Tag: a single-bit error in a way's entry is corrected for the compare and reported
  (``AXL_ERR_TAG_CORR``). It is corrected in place: a request or scrub step that passes S3 and
  writes no tag itself writes the corrected entry of the lowest way in error back at S4 (a tag
  the operation writes carries the corrected entry anyway). A double-bit error makes the way
  invalid for this lookup and preferred for allocation. Its dirty bit cannot be trusted, so the
  way may have held a dirty line, which is lost: the error is reported as ``AXL_ERR_TAG_LOST``
  with the set (in the low bits of ``line``) and the way, at every lookup of the set until the
  way is written again.
- Data, per 64-bit word: a single-bit error is corrected in the returned, merged or written-back
  line and reported (``AXL_ERR_DATA_CORR``). An uncorrectable word (a double-bit error, or a
  word stored with the poison mark) is poisoned: reads, scratchpad reads, fill targets and the
  primary target of a FILL answer with ``rsp.poison[w]`` set for each such word ``w`` and with
  the line's own ``rsp.resp`` (OKAY; a failed refill keeps its error and has no data). An atomic
  whose operand word is poisoned answers SLVERR and writes nothing; an atomic whose operand word
  is clean is performed, answers OKAY with ``rsp.poison`` of the old line, and its result keeps
  the poison of the other words. Every access that reads an uncorrectable word reports
  ``AXL_ERR_DATA_UNCORR`` (``word``: the first uncorrectable word, with its syndrome). A
  full-line write (write hit, exclusive write that passes, SPM_WRITE) does not read the line it
  replaces, so it reports no error of the old line, corrected or uncorrectable (no record, no
  ``ecc_corr`` or ``ecc_uncorr`` event); the FILL of an MSHR into which a full-line write merged
  installs no poison of the refill and reports no ``AXL_ERR_MEM_READ``.
- Poison mark. A poisoned word is stored with its data and the check bits of that data XOR
  ``PoisonEcc`` = ``0x49`` (check bits 0, 3 and 6, the Hamming check bits at positions 1, 8 and
  64). Its syndrome is Hamming syndrome 73 with odd overall parity. Why this pattern:

  - The (72,64) code uses positions 0 (overall parity) to 71. An odd-parity syndrome names a
    single-bit error only if its Hamming syndrome is a position, 0 to 71; 73 is none, so the
    decoder reports the marked word uncorrectable and corrects no data bit (``axl_secded_dec``:
    "odd overall parity with a syndrome beyond the last position").
  - One more upset of any bit at position ``p`` (0 to 71) gives Hamming syndrome ``73 ^ p``,
    never 0 since ``p < 73``, with even overall parity: a double-bit error, uncorrectable. So
    no single upset of a marked word decodes as clean or correctable. (A double-bit pattern,
    such as the inversion of two check bits, is one upset away from an odd-parity syndrome
    that names a position, and would then be "corrected" into good-looking data.)
  - An odd-parity syndrome outside the positions cannot be avoided by a single pattern with
    stronger guarantees: two upsets of a marked word may name a position again, as three
    upsets of a good word do; that is beyond SECDED.
  - A fresh double-bit error (even parity, not the mark) is one upset away from a
    miscorrection. A read, fill target, clean or scrub step that finds one rewrites the line
    through the merge buffer at S5 like a corrected line, and the drain stores the word with
    the mark; so does a line with a corrected word and poisoned words, whose poisoned words
    keep the mark (in-place correction never clears the poison of another word).
- Where poison is kept: the data array (the mark), the merge buffer (one flag per word), the
  write-back buffer (one flag per word, sent as ``wb.poison``) and the responses
  (``rsp.poison``). The MSHR's pending data holds only bytes written by requesters, which are
  never poisoned, so it has no poison field; poison of a refill is taken from the fill (the
  ``poison`` flags of the arrived words), and one flag per entry, ``full``, records that a
  full-line write allocated or merged into it.
- Writes (architecture, "Poison and error containment": one rule on every write path): a write
  request that is not a full-line write leaves every poisoned word of its line poisoned,
  whatever its strobes, a write of all eight bytes of the word included; its bytes are merged
  and stored with the word still marked. A full-line write (``req.full_line``: all 64 strobes of
  one request) replaces the line and clears the poison of every word. The other words keep their
  own poison (cache lines and scratchpad lines alike). The rule is judged per request: on the
  hit path the S5 merge keeps ``base_poison`` unless the request is a full-line write; at an
  install the refill's poisoned words stay poisoned unless the MSHR's ``full`` flag is set,
  whatever bytes its merged partial writes cover together, so two writes of one poisoned word
  leave the same poison whether they hit or merge into an MSHR. A scratchpad line, which is
  never invalidated, is repaired by a full-line SPM_WRITE. An invalidation drops the line in the
  cache with its poison; an eviction writes a dirty line back with it.
- Fill: ``fill.poison[w]`` installs word ``w`` poisoned unless a full-line write was merged into
  the MSHR (``full``); the FILL answers its primary target with that poison and reports
  ``AXL_ERR_MEM_READ`` (source ``AXL_ESRC_FILL``, the first poisoned word). A refill answered
  SLVERR or DECERR installs nothing and is not reported by the bank (its targets receive the
  response).
- Eviction: a dirty victim or a cleaned line with uncorrectable or poisoned words is pushed
  with those words as stored and ``wb.poison`` set for them, and raises ``AXL_ERR_WB_UNCORR``
  (source ``AXL_ESRC_EVICT``); the memory side sends the poison downstream and a later refill of
  the line brings it back in ``fill.poison``.
- Patrol scrubber (``axl_scrub``): while ``csr_i.scrub_enable``, every ``csr_i.scrub_interval``
  cycles (counted from the cycle after the previous step passed S3; 0 acts as 1) it issues a
  SCRUB step for the next ``{set, way}`` of the bank (way by way, then set by set, wrapping
  around) at the lowest S1 priority. The counter counts up and is compared with the current
  interval, so a new interval takes effect at once, also while scrubbing is on (a shorter one
  than the time already waited issues the step in the next cycle). A step that has waited the
  smaller of ``scrub_interval`` and 255 cycles at S1 is urgent and goes ahead of requests, so
  that traffic cannot starve the scrubber and a pass over the bank takes at most about twice
  the programmed time. At S3 the tags of the set are checked, reported and corrected as for a
  request; the line of the way is read at S4 when the way holds a valid line or is a scratchpad
  way, and is checked at S5: a corrected error is reported and written back, an uncorrectable
  one is reported (its line address is rebuilt from the tag) and stays poisoned (marked, if it
  was not yet). A step that meets a set hazard at S3 is dropped and issued again at once.
- Reaching the urgent and dropped-step paths from a test (observation points
  ``obs_scrub_urgent`` and ``obs_scrub_drop``): urgent, set ``scrub_interval`` to a small value
  such as 4 and keep ``req_valid_i`` high with read hits for more than that many cycles (the
  window issues one request per cycle, so the step waits 4 cycles and then takes S1 ahead of
  the next request). Dropped, enable the scrubber with ``scrub_interval`` 1 right after the
  reset sweep, when the walk is at set 0, and send atomics that hit a line of set 0 back to
  back: S1 holds each atomic for one cycle while the previous one is in S2, the step takes that
  cycle, and at S3 it meets the previous atomic in S4 (an ``upd`` operation of its set).
- Error records (``axl_err_rec_t``): ``kind``, ``src`` (``AXL_ESRC_ACCESS`` for a request, fill
  target or maintenance access; ``AXL_ESRC_SCRUB`` for a scrub step; ``AXL_ESRC_FILL`` for a
  poisoned fill; ``AXL_ESRC_EVICT`` for a victim or cleaned line; ``AXL_ESRC_MEM`` for a
  write-back answered with an error), ``bank``, ``line`` (the line; the set in the low bits for
  tag errors), ``way``, ``word`` (data errors), ``syndrome`` (the word's syndrome for array
  errors, the tag's for tag errors, the response code for ``AXL_ERR_MEM_WRITE``, zero
  otherwise) and ``ovf``. Sources per cycle: S5 data errors (one record), write-back errors
  (one), S4 tag errors (one). The new records of a cycle enter, in that order, a queue of four
  records per bank; one record leaves per cycle, oldest first, into the output register
  (``err_valid_o`` is registered; a record goes straight to it when the queue is empty, one
  cycle after its source). A record that finds the queue full is dropped
  (``obs_err_drop``) and the next record to leave after the drop has ``ovf = 1``. The queue
  drains at one record per cycle whatever the traffic, so records are lost only when more than
  four arrive faster than one per cycle, for example three sources reporting in two consecutive
  cycles while the queue holds two.
- Write-back answered with an error: ``AXL_ERR_MEM_WRITE`` (source ``AXL_ESRC_MEM``).
- Error injection (``inj_i``, ``axl_inj_t``, broadcast to every bank; this bank acts when
  ``inj_i.valid`` and ``inj_i.bank == BankIdx``): the command arms the data array (``tag = 0``)
  or the tag arrays (``tag = 1``); a new command replaces an armed one. The armed injection
  flips codeword bit ``bitpos`` (and ``bitpos + 1``, wrapping to bit 0 past the last bit, when
  ``dbl``) of the next write of that array that leaves a codeword which a later read or scrub
  takes from the array, or with ``at_setway`` of the next such write of ``(set, way)`` (the low
  set and way bits of the bank; the data address is ``{set, way}``, a tag write names its set
  and way). A write that another write replaces before any read leaves the injection armed:

  - Tag array: a tag write that leaves the way valid fires it: a FILL's install, an update of a
    valid entry (``dirty`` set, ``prefetched`` cleared, a CLEAN's ``dirty`` cleared) or the
    in-place correction of a valid entry. Every later change of that entry is made by a request
    or scrub step that decodes the set at S3 first and reports the error. A write that makes the
    way invalid does not fire it: an allocation's invalidation of its victim way (the FILL's
    install writes the way again without a lookup), an INVAL or CLEAN_INVAL, the correction of
    an invalid entry, and the reset sweep.
  - Data array: a FILL's install fires it, and so does a merge-buffer drain unless, in the drain
    cycle, the entry is written again (a write merge or an atomic's line at S5, an atomic's word
    at S6: reads take the entry, and its next drain replaces the word) or dropped (S5), or the
    S4 operation makes the way invalid. A full-line write replaces the line without reading it:
    flipped bits of that line that no read has found are replaced with it. Data codeword bits are 0 to 63 for the
  data bits of word ``word`` and 64 to 71 for its check bits; tag codeword bits are 0 to
  ``EntW - 1`` for the entry (layout of "Tag entry") and the check bits above. A ``bitpos``
  beyond the codeword flips nothing. ``inj_done_o`` pulses for one cycle in the cycle after the
  write. The flipped bits are in the write data, so the stored word is exactly the codeword
  with those bits inverted (a poison mark or an earlier error of the same word stays as well).

Operations not built
--------------------

Every operation of ``axl_op_e`` is built. An encoding outside ``axl_op_e`` is answered SLVERR
without a state change.

Known limitations
-----------------

- Capacity fallback: with the wait table full, a request that must wait holds the request
  window (every request behind it in the bank waits too) until an entry frees. In the busy phase
  of ``gateway/perf_hit_under_miss`` (atomic misses, stores behind misses and more misses than
  MSHRs in one bank) temporary counters saw no cycle of it in 1,000; the table size was not
  otherwise tuned by measurement. Parked entries of
  different lines replay lowest entry first, without an age order across lines.
- Error records are queued four deep: more than four records arriving faster than one per
  cycle lose the newest ones (the next record leaving has ``ovf``). An uncorrectable tag or
  poisoned line is reported at every access, so a hot poisoned line can fill the queue.
- A single-bit tag error in a second way of the same set, or in a way other than the one the
  operation writes, is corrected by a later access or scrub step, not by this one.
- In-place data correction is skipped when the merge buffer has fewer than two entries to spare
  at S5 or an
  atomic's result word uses its write port at S6; the next read or scrub step corrects the
  line.
- An atomic whose operand word is uncorrectable or poisoned answers SLVERR and writes nothing;
  the AXI reference documents leave the memory effect of a failed atomic to the
  implementation.
- Not synthesized since they were added: the exclusive scratchpad decision (the reservation
  compare, already an S3 input of the cacheable exclusive write, now also selects the SPM
  action and its wait; the table's ``spm_ok`` is a select of the registered ``spm_ways`` into the
  pending-update flag), the clean's wait for a write-back in flight (``lk_busy``, a register,
  selected by the decoded dirty bit beside the existing write-back-room term) and the poison
  rule (the record's ``full_line`` bit at S5 in place of eight 8-input ANDs of the strobes, and
  one ``full`` flop per MSHR set from the S4 record). None adds a stage or a register to the
  hit path; their slack is not measured.

Timing
------

Every configuration field the bank reads (``part_ways``, ``spm_ways``, ``pf_mshr_reserve`` at
S3, ``scrub_enable`` and ``scrub_interval`` in the scrubber) comes from one register at the
bank's input (``csr_q``, reset to zero) rather than from ``csr_i`` directly, so that no path
starts at the register block's output wiring: a change of the partition masks, the scratchpad
ways, the prefetch MSHR reserve or the scrubber settings takes effect one cycle later than the
register block drives it. The register block
already changes them only between operations that depend on them (the scratchpad drain, the
maintenance sequence), so the added cycle changes no ordering.


Array inputs. The tag array's address, enables and write data come from the tag write register
when a write lands (the S4 tag write is built from registers: the S4 decision's entry or, for a
FILL, the line of its S4 record and the MSHR's way, partition, prefetch flag and pending-byte
mask; encoded and placed into the set word at S4, then registered), and from the S1 arbitration
for a read. The data array's request, write enable and address come from registers loaded at
S3 (see "Data array"); its write data is the S4 encode of the fill line or of the draining
merge-buffer entry. Those registers are inside ``axl_ram_1p`` (``RegCtl = 1``): on ASAP7 each
macro column has its own address and write-enable register and a chip-enable register per
macro (Gateway: 15 columns of two ``fakeram7_2048x39``, so each address flop drives two macro
pins), marked ``keep`` so that synthesis does not merge the copies; a further copy of the
request, write enable and macro row drives the output row select, and ``axl_bank_data`` keeps
one copy of the address (``addr_q``) for the injection compare. At S3 each of those address
bits therefore drives about 17 flops instead of one. In ``axl_bank_data`` the S3 decision's
read flag (``nx_rd_i``, the last to settle) enters the request, write enable and address select
at their last gate (the sweep never meets an operation, so the address is the operation's for a
read or FILL and otherwise the sweep's or the drain's, selected from early signals). The data
injection is decided in the write's own cycle from registers (the owner flags, ``addr_q``,
the ``{set, way}`` of the operations in S4, S5 and S6 with their decision flags, the
armed command) and flips the write data after the encoder, so no path from the S3 decision
reaches it. The write data pins are not registered in the wrapper: the FILL's line (with the
bytes merged into its MSHR by a write in S4 in the same cycle) and the draining entry are
known only at S4, and each write data bit drives one macro pin. The set-word forwarding
adds a two-input select per bit in front of the S2 and S3 word registers (the RAM output, the
write register, the word being written), with a set compare of registered sets; the
replacement state has the same forwarding on 15 bits.

Landed-word read. In a cycle in which a tag write lands, the front may issue a request of the
landing set. Its S1 condition is a compare of the candidate's set with ``tag_land_set`` (the
write register's set, a flop), built like the atomic hold's compare with the set in S2 and
evaluated in parallel with it, ORed with the FILL's own issue condition less the landing
(computed for the FILL's arbitration anyway), so the request's issue term gains one AND-OR input
and about one level behind the window's candidate select. At S2 the word register's input gains
one more two-input select, in front of the set-word forwarding: the RAM output or the
landed-word register (``lnd_word_q``, one word of ``Ways * RamW`` flops, 624 on Gateway, loaded
by every landing write), selected by a flag flop (the S1 read was made while a write landed).
The RAM data path thus gains one mux level behind the macro's access time; the compare of the
landed word's set with the S2 set (two registers, 8 bits on Gateway) only feeds the read-done
flag and selects no data. S3 is unchanged: it decodes the registered S3 word as before. The
first column of the figures below includes the landed-word read; the earlier columns do not.

Measured with ``make synth-units SYNTH_UNITS=bank`` (Gateway bank 0 alone, ASAP7 slow corner
for setup and fast corner for hold, before layout, ideal clocks; ``synthesis.rst``). The first
column is this RTL (the registered data-array inputs per macro column, the data injection
decided at S4, the exclusive table's pending update and the one-hot hit-entry select of
``axl_bank_ctl``); the second is the same RTL without the one-hot hit-entry select; the other
two are earlier measurements, of RTL before the landed-word read and the wait table's present
form, kept for comparison. No run of the unchanged RTL just before these changes finished (it
was stopped after 35 minutes in the technology mapping on the loaded machine), so the gain of
the first three changes is not measured on its own.

.. list-table::
   :header-rows: 1
   :widths: 16 24 22 19 19

   * - Figure
     - This RTL
     - Without the one-hot hit-entry select
     - Earlier (one data address register)
     - Earlier (per-way tag arrays, unregistered macro inputs)
   * - Cells, flops
     - 277,808, 45,481
     - 276,417, 45,481
     - 258,166, 44,005
     - 251,145, 42,687
   * - Macros (data, tag)
     - 33 (30 ``fakeram7_2048x39``, 3 ``fakeram7_256x256``)
     - 33
     - 33
     - 62 (30 ``fakeram7_2048x39``, 32 ``fakeram7_256x32``)
   * - Std-cell area, macro area (um2)
     - 38,239, 108,872
     - 38,204, 108,872
     - 35,545, 108,872
     - 34,548, 111,624
   * - Setup WNS (worst path)
     - +97.0 ps: the input ``fill_beat_valid_i`` (a port path under the SDC's input delay)
       into the replacement state's read register; register to register +207.4 ps: S3 tag word, tag decode and
       compare, S3 decision, the data port's request into a column's chip-enable register
       (27 of 31 cells logic)
     - +43.5 ps (the input ``fill_beat_i``, same endpoint); register to register +58.7 ps: S3
       tag word, S3 decision, the wait table's park into ``u_wait.dep_q`` (31 of 37)
     - +167.5 ps (S3 tag word, S3 decision, data-port owner, injection address compare into the
       data injection register; 29 of 36 cells logic)
     - +24.7 ps (``s4_valid_q``, the data macros' write enable of fanout 31, the injection
       flip, a data macro's ``wd_in``; 8 of 15)
   * - S3 endpoints of the files of this document
     - data macros' chip enables +207.4 ps, column address registers +216.4 ps, the merge
       buffer's drain +217.6 ps, ``s4_dec_q`` +249.4 ps, write enables +271.4 ps; exclusive
       table pending flags +420.1 ps; the wait table (``axl_bank_wait``) from +220.4 ps
     - data macros' column address registers +75.6 ps, ``s4_dec_q`` +88.7 ps, chip enables
       +107.9 ps, the merge buffer's drain index +131.1 ps, write enables +144.2 ps; exclusive
       table pending flags +269.3 ps
     - data injection register +167.5 ps; ``s4_dec_q`` +445.3 ps
     - ``s4_dec_q`` +540.7 ps
   * - Named paths: S6 atomic, S4 tag write, tag write register into the tag macros
     - +513.1, +785.8, +1,837.5 ps
     - +470.2, +620.8, +1,837.6 ps
     - +509.4, +785.2, +1,838.5 ps
     - +626.5, +269.8 ps (into the tag macros)
   * - Hold WNS, fast corner
     - -2.3 ps: a chip-enable register straight into its data macro's ``ce_in`` (47.7 ps
       against the macro's 50 ps hold; 30 endpoints), -1.4 ps on the tag write register into
       the tag macros' ``wd_in`` (624 endpoints); the address registers +1.1 ps. Left to the
       flow's hold repair, which has not run
     - the same
     - -1.6 ps: the tag write register straight into the tag macros' ``wd_in`` (624 endpoints)
     - +30.8 ps

Without the one-hot select the S3 paths were longer than those of the earlier measurement by
about 350 ps for the same decision endpoint (``s4_dec_q``): the RTL between the two runs gained the
landed-word read, the wait table's park with its dependency and wake records, and per-word
poison. The S3 decision is the bank's timing limit: from the S3 tag word, the SECDED syndrome
(six XOR levels, about 330 ps), the correction and the tag compare reach the hit vector at
about 740 ps; the decision (hit, resources, wait, squash) takes the next 800 ps, and the
endpoints' own logic (the wait table's entry select and fanout, the data port's address select
and its 17 loads per bit) the rest (figures read from that run's worst path). The one-hot
hit-entry select removes the hit-way encoder and a 16-to-1 multiplexer from the maintenance and
hit-entry terms of the decision; it was the only RTL change between the two runs of this RTL,
in which the worst register path went from +58.7 ps to +207.4 ps (how much of that is the
synthesis run's own variation was not measured). The next steps, not built, are the decision's wait terms with the hit as the last select, and the
victim choice at S4 (below). The third column's synthesis outlasted the script's 2,400 s limit
on the loaded machine, so the flow step was let finish and the script's two OpenSTA runs were
made by hand with the same settings.

S3 holds the longest logic: tag SECDED decode (about 12 gate levels for the 32-bit entry), the
26-bit compare and 16-way OR (about 7 levels), hit-way encode (4 levels) and the decision (about
6 levels), about 30 levels or 1.5 ns at the slow corner, within the 2 ns stage but with little
margin. If it fails, the victim choice moves to S4 (the first victim candidate is known at S3
without the tree walk). The MSHR and write-back lookups are registered at S2 (16 x 34-bit and
8 x 34-bit compares). S5: data decode (12 levels), forwarding mux and byte merge (3 levels).
S4: 16:1 line-buffer mux and the 576-bit encode (about 10 levels) into the RAM; the refill beat
write into the line buffer is a 4-bit entry decode and a 3-bit position compare ANDed with the
byte's pending mask into each byte's enable (about 5 levels from the memory-side manager's beat
register); the CRIT request is the needed-words check and a 16-input priority encoder into the
S1 arbitration. The needed-words check has a flop part and a beat part: per entry and beat
position ``p``, "the missing needed words all lie in beat ``p``" is an 8-bit AND-OR of MSHR
flops (``need``, ``arrived``); the beat register selects one position (4- or 8-to-1 on
``fill_beat_i.beat``) and enables one entry (4-bit decode of ``fill_beat_i.mshr``), about 3
levels from the manager's beat register, then an OR with the flop term and the encoder (about 5
levels) into the S1 priority chain (``issue_crit`` and the lower-priority issues, about 4
levels). The same ``issue_crit``, ANDed with "S3 empty", selects the S4 operation register's
input (``s1_op`` or ``s3_op``, about 600 bits: a buffer tree of about 4 levels and a 2-to-1
multiplexer); the CRIT's ``s1_op`` itself is the 16-to-1 multiplexer of MSHR line addresses on
the encoder's index. From the beat register to the S4 register that is about 20 gate levels, or
about 1 ns at the slow corner by the per-level figure above, plus the wire from the manager's
beat register to the bank, which a floorplan keeps short (the beat already drives 16 x 64
byte enables of the line buffer from the same register). None of these paths has been
synthesized.
S6: the ALU's operands are registers (the word of the address is selected at S5, after the data
decode and forwarding mux: about 18 levels to the register); its critical path is the masking,
the 64-bit add, a four-way result select and the lane merge (about 1.7 ns at the slow corner by
the ALU's own estimate), followed by the merge buffer's two-input write-data select (line or
word) into the word registers: little margin in the 2 ns stage. If it fails, the result word can
be registered and written at S7, which lengthens the back-to-back atomic period to three cycles.
The corrected line is written at S5, after the decode, like a write hit's merged line.
S3 gains the atomic hazard exemption (two 34-bit compares of registered line addresses, in
parallel with the tag decode) and the in-place tag correction select (parallel to the
decision).

Assertions
----------

One-hot hit and no hit in two ways; a hit and an MSHR match for one line never together; MSHR
and write-back occupancy within bounds; no two valid MSHRs for one line; a fill only for a valid
MSHR whose refill was sent (``a_beat_allocated``; in ``axl_mshr`` ``a_beat_waiting``: only into an
entry that waits for its refill, ``a_beat_once``: each word of a line once, ``a_beat_last``:
``last`` exactly on the beat that completes the line); refill beats not during the reset sweep
and the fill queue never overflowing (``a_beat_in_sweep``, ``a_fillq_overflow``); CRIT before
FILL per MSHR (``a_fill_crit_owed`` at S1 in ``axl_bank_front``, ``a_fill_before_crit`` at S4,
``a_release_crit_owed`` in ``axl_mshr``), a CRIT only for an allocated MSHR whose needed words
have arrived (``a_crit_allocated``, ``a_crit_words``, ``a_crit_take_ready``), no write merged into
an MSHR that owes a CRIT (``a_merge_wr_crit``); handshake stability on ``req``, ``rsp``, ``refill``, ``wb``;
responses never lost (a counter of requests with a requester that are accepted minus responses
given stays within the bank's capacity, and reaches zero when the bank is idle); the request in
S3 is the oldest window entry unless it is a replay of the wait table; wait table: a park only
into a free entry, a park again, commit or retry only of an entry in flight, no dependency on a
free entry or on itself, every entry freed within 200,000 cycles (``a_wait_bounded``), the fill
queue head popped within 100,000 cycles (``a_fill_head_bounded``); exclusive table: no entry of
a line right after a committed write of that line (``a_no_resv_after_write``), a pass only on
the request's own valid entry; merge-buffer entries unique per ``{set, way}``, no write and drop
of one entry in a cycle; no data-array access during the reset sweep; scrubber: a step taken
only when presented, a result only for a step in flight; atomic ALU: operand aligned, operation
legal, known result for known inputs; known outputs. Cleans (``a_clean_rsp_after_wb`` in
``axl_bank``): a shadow of the write-back entries holding a clean's line, set at the push and
cleared at the write-back acknowledgement, and no response to a maintenance request whose tag is
in that shadow (or is being pushed in the same cycle); in ``axl_wbuf``, an acknowledgement only
for a handed entry not yet acknowledged, a response pending only in an acknowledged entry of a
clean, and a response issued only when one is pending. In ``axl_bank_front``, at most one kind
of operation issued per cycle. Containment (``axl_bank``): a response or write-back of a line
read from the array names every word the decode found uncorrectable in ``rsp.poison`` or
``wb.poison``; an atomic with a poisoned operand word writes nothing; the error queue holds at
most four records. Tag array (``axl_bank_tag``): each tag write's operation performed its S1
read, of the set it writes (``a_wr_own_read``); the word an S4 write modifies equals the set's
content in the array (``a_wr_word_current``, against a shadow of the landing writes; see "Tag
word read-modify-write"); while a tag write lands, the only operation issued that needs its
tag read is a REQ of the landing set (``a_tag_read_blocked`` in ``axl_bank``,
``a_land_fill_scrub`` and ``a_land_req_set`` in ``axl_bank_front``), and a read of the landed
word gets its set's array content (``a_lnd_word_current``, against the same shadow) from a
register loaded by the landing write of that set (``a_lnd_set``; two faults planted on a copy
of the RTL, the S2 select tied to the RAM data and the front's landing-set compare removed,
failed ``unit/tb_axl_bank_ctl`` seed 1 on ``a_wr_word_current`` and ``a_tag_read_blocked``);
a FILL's record line is its MSHR's line
(``a_fill_line``). Replacement: the update modifies the state of its own set
(``a_upd_own_set``). Data array: the registered port is the S4 operation's access
(``a_data_port_s4`` in ``axl_bank``), with one owner per cycle (``a_port_owner``) and request
and write enable presented to the wrapper a cycle earlier that agree with the owner, and the
access address copy that agrees with the presented address (``a_port_req``, ``a_port_we``,
``a_port_addr``); an injection
fires only on a write other than the sweep (``a_inj_write``), and a drain that fires it leaves
the merge buffer, neither kept by a write nor dropped in its cycle (``a_inj_drain_leaves``);
a tag injection fires only on a write of a valid entry (``a_inj_valid_entry`` in
``axl_bank_tag``); a full-line write hit does not read the array and raises no data error
record, and a FILL after a merged full-line write installs no poison (``a_full_line_no_read``,
``a_full_line_no_err``, ``a_full_fill_no_poison`` in ``axl_bank``); the merge buffer's
planned drain entry is still held, at the planned address, in its drain cycle
(``a_drain_held``).

Performance events
------------------

``pmu_evt_o`` (``axl_pmu_evt_t``, ``axl_bank_pmu``) is a register of one-cycle strobes, driven
every cycle. The request events are taken from the operation in S4 (its S3 decision
registered): ``rd_hit`` (READ, RD_HIT), ``rd_miss`` (READ, ALLOC or MERGE_RD), ``wr_hit`` (WRITE,
WR_HIT), ``wr_miss`` (WRITE, ALLOC, MERGE_WR or WR_AROUND), ``amo`` (an atomic hit performed),
``pf_useful`` (first demand hit of a line filled by a prefetch), ``pf_late`` (demand access
merged into an MSHR opened by a prefetch), ``evict`` (ALLOC whose victim way held a valid line).
``park`` (a new wait-table entry) and ``replay`` (a replay of the wait table reaching S3, or a
request squashed at S3 for a replay) are decided at S3 by requests that do not reach S4 (except
an atomic miss, whose allocation does: the same request), registered so that they fall in the
S4 slot of their request; ``ev_src`` and ``ev_part`` name the request of the request events of
the cycle (a partition ID at or above ``NumParts`` counts as partition 0, as for allocation).
``wb``: a write-back handed to the memory side; ``mshr_full``: no free MSHR; ``ecc_corr`` and
``ecc_uncorr``: a data or tag error record raised (S5 data, S4 tag). Occupancy: ``occ_inc`` with
``occ_inc_part`` when a FILL installs its line (the MSHR's partition), ``occ_dec`` with
``occ_dec_part`` when a valid line leaves at S4 (the victim of an allocation, or a line invalidated
by INVAL or CLEAN_INVAL), with the partition stored in its tag. A line lost to an uncorrectable tag
error is not counted. The events leave the bank one cycle after S4.

Observation points
------------------

Signals in ``axl_bank`` for a passive coverage monitor (one-cycle strobes unless stated):

- ``obs_rd_hit``, ``obs_wr_hit``: a read or write hit at S3 (action issued to S4)
- ``obs_miss``: an MSHR allocation (primary miss) at S4
- ``obs_merge``: a target or write merged into an MSHR at S4
- ``obs_evict``: a dirty victim pushed into the write-back buffer at S5
- ``obs_wb_around``: a non-allocating write pushed at S5
- ``obs_fill``: a FILL at S4 (with ``obs_fill_err`` when its response is not OKAY)
- ``obs_replay``: a squash at S3 (``obs_replay_wait`` when it waits for a resource, parked or
  held in the window)
- ``obs_wmb_fwd``: a line taken from the merge buffer at S5
- ``obs_wmb_drain``: a merge-buffer drain at S4
- ``obs_wb_wait``: an allocation that waits for a write-back of its line
- ``obs_wb_send``: a write-back handed to the memory side
- ``obs_amo``: an atomic hit passes S3 (``obs_amo_fwd`` when it is exempt from the hazard of an
  atomic on its line in S5 or S6); ``obs_amo_miss``: an atomic's MSHR allocation at S4;
  ``obs_amo_cmp_eq``: a compare-and-swap whose compare matched, at S6
- ``obs_spm``: a scratchpad access at S5; ``obs_spm_decerr``: a DECERR answer at S5
- ``obs_maint``: a maintenance operation at S5 (``obs_maint_wb`` when it pushed a line, which is
  answered later by an MRSP)
- ``obs_scrub``: a scrub step passes S3
- ``obs_tag_fix``: an in-place tag correction at S4; ``obs_data_fix``: a corrected line written
  into the merge buffer at S5
- ``obs_wr_valid``, ``obs_wr_line``: a write ordered at S5 (merge buffer, MSHR pending data or
  write-back buffer) and its line
- ``obs_park``: a request parked in a new wait-table entry (``obs_park_behind`` when it parked
  behind a parked request of its line); ``obs_park_again``: a replay parked again in its entry;
  ``obs_hold``: a request that must wait holds the window (table full)
- ``obs_sync``: a SYNC marks the write-back buffer at S5; ``obs_excl_fail``: an exclusive write
  failed at S3
- ``obs_err_drop``: an error record dropped because the error queue was full
- ``obs_scrub_urgent``: an urgent scrub step issued at S1; ``obs_scrub_drop``: a scrub step
  dropped at S3 by a set hazard
