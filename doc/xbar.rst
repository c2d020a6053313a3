Request crossbar microarchitecture
==================================

This document describes ``axl_xbar``, the request crossbar between the requesters (port front
ends, stream prefetcher, maintenance engine) and the banks. Its ports are those of the
architecture specification, section "Unit boundaries", entry "Request crossbar"; it owns cycle 2
(request) and cycle 8 (response) of the hit-latency budget.

.. contents::
   :local:

Files and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``rtl/xbar/axl_xbar_pkg.sv``
     - the narrow request and response records of the auxiliary requesters (private to the
       crossbar); the request's command and data part are ``axl_pkg::axl_req_cmd_t`` and
       ``axl_pkg::axl_req_data_t``
   * - ``rtl/xbar/axl_xbar_voq.sv``
     - input side of one requester: a header buffer shared by its banks, an order queue and a
       data slot per bank (more than one bank), or a pass-through (one bank)
   * - ``rtl/xbar/axl_xbar_stage.sv``
     - request register of one bank: a spill register of two entries, each a header register
       and a data register
   * - ``rtl/xbar/axl_xbar.sv``
     - top: input registers of the auxiliary requesters with the bank hash, one
       ``axl_xbar_voq`` per requester, per-bank arbiters and request registers, per-requester
       arbiters and response registers
   * - ``rtl/xbar/xbar.f``
     - file list (names only its own file; the package, ``+incdir+rtl/include`` and the common
       cells come from the top-level list)

Parameter ``Cfg`` (``axl_pkg::axl_cfg_t``, default ``axl_pkg::CfgGateway``). Derived, as local
parameters of the port list: ``NumReq = Cfg.NumPorts + 2`` and ``NumBanks = Cfg.NumBanks``.
Local parameters: ``PortBufDepth = 4 x NumBanks`` and ``AuxBufDepth = 2 x NumBanks`` (header
buffer entries of a port and of the prefetcher or the maintenance engine, shared by the
requester's banks, built only with more than one bank), one data slot per port and bank
(likewise), ``QosClassW = 2`` (``AxQOS[3:2]`` is the QoS class). Common cells used:
``axl_qos_wrr_arb``, ``axl_rr_arb``, ``axl_spill_reg``, ``axl_fifo``, ``axl_cg_reg``,
``axl_prio_enc``. The data slots and the request registers' header
and data registers are ``axl_cg_reg`` groups: one clock gate per entry and no enable
multiplexer per bit. The payload of the spill registers and queues is whatever ``axl_spill_reg``
and ``axl_fifo`` build.

.. list-table:: Sizes per configuration
   :header-rows: 1

   * - Quantity
     - Gateway
     - Controller
     - Smoke point
   * - Requesters ``NumReq`` (ports, prefetcher, maintenance)
     - 6 (0-3, 4, 5)
     - 4 (0-1, 2, 3)
     - 5 (0-2, 3, 4)
   * - Banks, hashed bank-select bits ``b``
     - 4, 2
     - 1, 0
     - 2, 1
   * - Header buffer entries of each port (``PortBufDepth``, 96 header bits each; none with
       one bank)
     - 16
     - 0
     - 8
   * - Header buffer entries of the prefetcher and of the maintenance engine
       (``AuxBufDepth``, the 60 bits of ``xbar_aux_t`` each; none with one bank)
     - 8
     - 0
     - 4
   * - Order queues (one per requester and bank, ``axl_fifo`` of as many buffer indices as
       the requester's buffer has entries; none with one bank)
     - 24
     - 0
     - 10
   * - Data slots per port, one per bank (640 bits: ``wdata``, ``wstrb``, ``amo_cmp``; none
       with one bank)
     - 4
     - 0
     - 2
   * - Request registers (two entries of a 96-bit header and a 640-bit data part each)
     - 4
     - 1
     - 2
   * - Input registers of the prefetcher and the maintenance engine (the 60 bits of
       ``xbar_aux_t`` and the bank index, two entries each)
     - 2
     - 2
     - 2
   * - Response registers of the ports (``axl_rsp_t``, 537 bits, one entry each)
     - 4
     - 2
     - 3
   * - Response registers of the prefetcher and the maintenance engine (every response field
       but ``rdata`` and ``poison``: 17 bits, one entry each)
     - 2
     - 2
     - 2

Storage of the request path in bits (payload flops; pointers, counts and busy bits apart):

.. list-table::
   :header-rows: 1

   * - Storage
     - Gateway
     - Controller
     - Smoke point
   * - header buffers: ``NumPorts x PortBufDepth x 96 + 2 x AuxBufDepth x 60`` (more than
       one bank)
     - 7,104
     - 0
     - 2,784
   * - order queues: ``NumPorts x NumBanks x PortBufDepth x log2(PortBufDepth) + 2 x
       NumBanks x AuxBufDepth x log2(AuxBufDepth)`` (more than one bank)
     - 1,216
     - 0
     - 176
   * - data slots: ``NumPorts x NumBanks x 640`` (more than one bank)
     - 10,240
     - 0
     - 3,840
   * - input registers of the auxiliary requesters: ``2 x 2 x (60 + bank index)``
     - 248
     - 244
     - 244
   * - request registers toward the banks: ``NumBanks x 2 x (96 + 640)``
     - 5,888
     - 1,472
     - 2,944
   * - total
     - 24,696
     - 1,716
     - 9,988

Response registers: ``NumPorts x 537 + 2 x 17`` bits, 2,182 on Gateway, 1,108 on Controller,
1,645 at the smoke point. (The header widths in these tables are those of the record before
``axl_req_cmd_t`` took the bank's two fields ``wd`` and ``full_line``; the crossbar drives
both zero, so they are constant bits of its registers.)

The request registers of the crossbar before this structure were spill registers of the whole
736-bit record (``NumBanks x 2 x 736``, 5,888 bits on Gateway), the auxiliary input registers
and queues held the 96-bit header (392 and 1,536 bits) and every response register the whole
537-bit record (6,444 bits on Gateway): 21,128 bits on the request path and 6,444 in the
response registers on Gateway. The request registers keep the bits of that structure (two
whole requests per bank); a structure with one data register per bank, the data of a request
in the skid entry left in its requester's slot, would save 640 bits per bank but lowers
``perf_hit_under_miss`` (see "Throughput of the request register"). Queues that carried the
whole record would need ``NumReq x NumBanks x 2 x 736`` bits, 35,328 on Gateway for the queues
alone, against 18,560 for the header buffers, order queues and data slots. A crossbar without
queues (one head register per requester) blocks a requester's requests to every bank behind one
busy bank.

Ports for the integrator
------------------------

Every array is a packed array with index 0 at the least significant end; a record array is a
packed array of the ``axl_pkg`` record (``axl_req_t [NumReq-1:0] req_i``), so element ``r`` is
``req_i[r]``.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock; asynchronous active-low reset
   * - ``csr_i`` (``axl_csr_t``)
     - in
     - register values; only ``hash_mask`` and ``port_weight`` are used
   * - ``req_valid_i[NumReq]``, ``req_ready_o[NumReq]``, ``req_i[NumReq]`` (``axl_req_t``)
     - in, out, in
     - head request of each requester; index ``r``: port ``r`` for ``r < NumPorts``,
       prefetcher at ``NumPorts``, maintenance engine at ``NumPorts + 1``; a port's request
       comes from a register and carries its bank (``bank_valid`` set)
   * - ``rsp_valid_o[NumReq]``, ``rsp_ready_i[NumReq]``, ``rsp_o[NumReq]`` (``axl_rsp_t``)
     - out, in, out
     - responses, same indexing
   * - ``bank_req_valid_o[NumBanks]``, ``bank_req_ready_i[NumBanks]``,
       ``bank_req_o[NumBanks]`` (``axl_req_t``)
     - out, in, out
     - request to bank ``k``, unchanged from the requester
   * - ``bank_rsp_valid_i[NumBanks]``, ``bank_rsp_ready_o[NumBanks]``,
       ``bank_rsp_i[NumBanks]`` (``axl_rsp_t``)
     - in, out, in
     - response of bank ``k``, routed by ``rsp.src``

Connection rules: a requester sets ``req.src`` to its own source code (``AXL_SRC_PORT0`` to
``AXL_SRC_PORT3`` for port ``r``, ``AXL_SRC_PF``, ``AXL_SRC_MAINT``); the requester index is
derived from it for the response (``AXL_SRC_PF`` to ``NumPorts``, ``AXL_SRC_MAINT`` to
``NumPorts + 1``), so the index ``r`` at which a requester is connected must be the one above.
A port requester chooses the bank of every request itself and sets ``bank_valid``: the bank hash
below for a cacheable line, the window's bank for a scratchpad access (the front end does so
before its request register). The prefetcher and the maintenance engine may leave
``bank_valid`` clear; the crossbar hashes their requests. The data part of a request (``wdata``,
``wstrb``, ``amo_cmp``) is carried only for the operations WRITE, ATOMIC and SPM_WRITE; every
other operation reaches the bank with it zero (the front end drives it zero for reads). The
prefetcher and the maintenance engine issue no operation with data (assertion), and drive only
the fields of ``xbar_aux_t`` (operation, line address, tag, partition, prefetch hint,
``alloc``, ``setway``, ``part_match``, ``range_match``, ``bank_valid``, ``bank``, ``way``):
their ``src`` is their own source code and every other field, the byte offset of the address
included, is zero (assertion ``a_aux_fields``). The crossbar rebuilds their request from those
fields, and drives ``rdata`` and ``poison`` of their responses zero (they read neither).
Bank ``k`` of the crossbar is ``axl_bank`` with ``BankIdx = k``.

Request path
------------

Bank of a request
  For ``NumBanks > 1`` the bank is ``req.bank[b-1:0]`` when ``req.bank_valid`` is set (every
  port request, set/way maintenance, scratchpad), else for each bank-select bit ``i``:
  ``bank[i] = line[i] ^ ^(line[b+31:b] & csr_i.hash_mask[i])``, with ``line = req.addr[39:6]``
  (architecture specification, section "Address map and request attributes", entry "Bank
  hash"): one 32-bit AND and a five-level XOR tree per bit. For one bank every request goes to
  bank 0. The hash is never in front of the arbiters: a port's front end computes it on each of
  its sources in parallel with its own arbitration and registers the bank with the request
  (``axl_fe_req_mux``); the prefetcher's and the maintenance engine's requests are hashed at the
  input of their input register (below). An assertion (``a_port_bank_hash``) recomputes the hash
  of every cacheable port request.

Input register of the auxiliary requesters
  The prefetcher and the maintenance engine each feed an ``axl_spill_reg`` that stores the
  fields they drive (``xbar_aux_t``, 60 bits) and the bank index; the 96-bit header is rebuilt
  after it with the requester's source code and zero constant fields (``join_aux``).
  ``req_ready_o`` of these two requesters comes from its flop; their requests reach the queues
  one cycle later than a port's. Neither is on the hit-latency path.

Queues per requester (``axl_xbar_voq``)
  With one bank (Controller) no queue and no data slot is built: a request that waits for the
  bank has no other bank's requests behind it to let pass, and it waits in its requester's own
  request register (the front end's spill register, the auxiliary requesters' input register).
  ``axl_xbar_voq`` then passes the request to the bank's arbiter, and ``req_ready_o[r]`` is the
  arbiter's take: a path from the bank's request register state and the other requesters'
  request registers through the arbiter into the requester's register enables, all from flops.

  With more than one bank each requester ``r`` has virtual output queues over a shared buffer:
  a header buffer of ``BufDepth`` entries (``PortBufDepth`` for a port, ``AuxBufDepth`` for the
  prefetcher and the maintenance engine), a free vector of one flop per entry, one order queue
  per bank (``axl_fifo`` of ``BufDepth`` entry indices, no fall-through) and, for a port, one
  data slot per bank. The order queue of bank ``k`` holds, in acceptance order, the indices of
  the entries whose requests wait for ``k``; its head names the head request of ``(r, k)``.
  The buffers of the prefetcher and the maintenance engine hold the 60 bits of ``xbar_aux_t``
  per entry and rebuild the header at their output (``join_aux``, the requester's source as a
  parameter).

  - Acceptance. A request is accepted (``req_ready_o[r]``) when the buffer has a free entry
    and, for an operation with data, its bank's data slot is free: the OR of the free vector,
    and the inverse of the slot's busy flag selected by the request's bank and operation, all
    flops. No grant reaches ``req_ready_o[r]``.
  - Pass-through. While the order queue of its bank is empty the request is presented to that
    bank's arbiter in the cycle it arrives; if it wins there (the request register has room)
    it passes straight through and is stored nowhere.
  - Store. Otherwise it is written into the lowest free entry (a priority encoder over the free
    vector), whose index is pushed into the bank's order queue, and its data part, if any, goes
    into the bank's data slot. A bank's requests therefore hold at most one operation with
    data, and when that operation is the head its data is the slot's: no slot index and no
    slot search.
  - Head and release. The head of ``(r, k)`` is the entry named by the head of ``k``'s order
    queue while that queue holds an index, else the input passing through. A grant pops the
    order queue, sets the entry's free flop and frees the data slot of a head with data, all at
    that edge (the request register captures the header and the data then). Up to
    ``NumBanks`` entries are released in a cycle and one is allocated; an entry released in a
    cycle is allocated from the next one, so allocation and release never meet on an entry.
    The queue outputs the slot's data while the slot is busy and the input's otherwise (a head
    with data whose slot is free is the input passing through).

  The heads of one requester's banks compete at their own banks independently, so a request
  waiting at a busy bank does not block the requester's requests to other banks, and one
  requester may be served by several banks in one cycle. A requester is held only when every
  entry of its buffer holds a waiting request (for any of its banks) or, for an operation with
  data, when an operation with data of the requester already waits for that bank.

  Depth. A port's buffer lets one bank that cannot take requests (its MSHRs, wait table and
  request window full) hold up to ``PortBufDepth`` of the port's requests, half of its 32
  reads on Gateway, before the port's requests to the other banks stop behind it; the miss
  bandwidth argument of the architecture ("Throughput arguments", "Miss bandwidth") needs the
  other banks' MSHRs to stay busy meanwhile. Queues of a fixed depth per bank would stop the
  port after that many requests for one bank whatever the other queues hold: at two entries per
  bank the requesters stopped behind one congested bank while the MSHRs of the other banks went
  idle (the measurements are in the architecture). The shared buffer gives all its entries to
  whichever bank needs them, for 16 entries per port on Gateway against 8 in queues of two.
  The prefetcher and the maintenance engine keep the storage of two entries per bank.

Write data only for writes
  The ``axl_req_t`` record is unchanged at both sides. Inside the crossbar it is split
  (``axl_xbar_pkg``) into a header of 96 bits (every field but ``wdata``, ``wstrb`` and
  ``amo_cmp``) and a data part of 640 bits. Every queued request stores its header; only an
  operation with data stores its data part, in its bank's data slot, and only the ports have
  data slots and data paths. The request register selects the header and the data separately
  and joins them at its output; an operation without data leaves it with the data part zero.

Per-bank arbitration
  Bank ``k`` has an ``axl_qos_wrr_arb`` over the ``NumReq`` queue heads for ``k``. QoS is the
  head's ``qos`` (AxQOS, carried by the front end). The arbiter advances (takes a credit) only
  in a cycle in which the grant is transferred. The rule is in "QoS and bandwidth share" below.

Request register (``axl_xbar_stage``)
  The winner's header, selected by the one-hot grant (an AND-OR over the ``NumReq`` heads, no
  index encoder), enters the bank's request register: ``bank_req_valid_o`` one cycle after the
  request handshake of a port (budget cycle 2: pass-through of the empty queue, arbitration and
  this register), two cycles after that of the prefetcher or the maintenance engine. The
  register is a spill register, output entry A and skid entry B, whose ``in_ready`` is the
  flop "B empty", so ``bank_req_ready_i`` never reaches a requester. Each entry is a 96-bit
  header register and a 640-bit data register (``axl_cg_reg`` groups, each with its own clock
  gate, loaded with the entry):

  - the data part of the granted request is the granted port's input or data slot, an AND-OR
    over the ``NumPorts`` ports by the grant masked with a per-port "head carries data" decode,
    zero for an operation without data or a request of the prefetcher or the maintenance
    engine;
  - a request taken while A is free or freed in this cycle goes to A, header and data part in
    the same edge; a request taken while A stays full (the bank stalls) goes to B, header and
    data part alike; in both cases the port's slot, if it held the data, frees at that edge;
  - when A is freed with B full, B's header and data part move to A; no request is taken in
    that cycle (B was full), as in a spill register.

Throughput of the request register
  The register takes one request in every cycle in which B is empty, exactly as a spill
  register of the whole record does: with the bank taking a request per cycle A is loaded in
  every cycle and B stays empty, and a stalled bank resumes at one per cycle. A write that
  waits in B holds no storage of its port, so the slot ``(r, k)`` frees when the write leaves
  the queue, and a further write of port ``r`` to the stalled bank ``k`` is accepted into the
  queue behind B instead of waiting in the port's request register, where it would hold back
  that port's later requests to other banks.

  Measured with a structure of one data register per bank beside A, whose skid entry left a
  write's data in its port's slot until B moved up (Verilator, ``dv/scripts/run_test.sh`` as
  ``make test`` runs it, ``COVERAGE=0``): ``perf_hit_under_miss`` seed 1, whose port 0 keeps
  bank 0 stalled with misses, atomics and stores, gave 0.990 on Gateway, 0.786 on Controller
  and 0.982 at the smoke point, against 0.998, 0.807 and 0.995 with a data register for each
  entry and with spill registers of the whole record. This document's structure keeps the
  data register of B for that reason (640 bits per bank). Measured on it in the same way, seed
  1: ``gateway/perf_hit_under_miss`` 0.998, ``controller/perf_hit_under_miss`` 0.807,
  ``smoke/perf_hit_under_miss`` 0.995; Gateway ``perf_hit_bw`` 3.993, ``perf_hit_latency`` 7
  cycles, ``perf_miss_bw`` 0.917, ``perf_miss_bw_dirty`` 0.979, ``perf_prefetch`` 92.292%,
  ``perf_atomic`` 2.000, ``perf_miss_latency`` 115 cycles. Every test of
  ``dv/tests/tests_gateway.list``, ``tests_controller.list`` and ``tests_smoke.list`` passed
  on it (``COVERAGE=0``; other seeds and the test-only configurations not run).

Concurrency
  All bank arbiters work in the same cycle, so up to ``NumBanks`` requests are transferred per
  cycle, also several of one requester (from its different queues). Each requester offers one
  new request per cycle.

QoS and bandwidth share
-----------------------

Rule
  A weighted round gives each requester ``r`` a number of credits at bank ``k``:

  ``credits(r) = max(1, w(r)) << AxQOS(r)[3:2]``

  with ``w(r) = csr_i.port_weight[r]`` for a port and 1 for the prefetcher and the maintenance
  engine, and ``AxQOS(r)`` the ``qos`` of ``r``'s head request for bank ``k`` at the start of
  the round (a requester with no head then gets ``max(1, w(r))``). So the QoS class
  ``AxQOS[3:2]`` of 0, 1, 2, 3 multiplies the weight by 1, 2, 4, 8; credits range from 1 to
  120 (7-bit counters). A requester with a head and a credit is eligible; among the eligible
  heads the highest AxQOS (all four bits) wins and equal AxQOS go round-robin; each grant that
  is transferred takes one credit. A new round starts (every count reloads) in the cycle in
  which no requester with a head holds a credit, and its credits apply in that cycle.

Bandwidth share
  When every requester keeps a head at bank ``k`` (saturation) each round gives ``r`` exactly
  ``credits(r)`` grants, so its share of the bank is ``credits(r) / sum over j of
  credits(j)``: it grows with the port weight and doubles with each QoS class. Example, four
  ports of weight 1 at bank ``k``, one with AxQOS 0xC and three with AxQOS 0: 8 / 11 of the
  bank's grants against 1 / 11 each. The auxiliary requesters take their share by the same rule
  with weight 1. AxQOS[1:0] orders service within the round only.

No starvation
  A requester with a head for bank ``k`` is granted within ``2 (NumReq - 1) x 120 + NumReq``
  transfers of that bank: the others can spend at most their credits of the round under way,
  then at most their credits of one new round before it (it holds a credit from the reload on,
  and round robin passes over every eligible requester). That is 1,206 transfers on Gateway,
  965 at the smoke point, 724 on Controller. The bound counts the bank's transfers, so in
  cycles it is the bound divided by the bank's acceptance rate. ``axl_qos_wrr_arb`` asserts it
  (``a_starve_bound``) for every requester.

Head-of-line blocking
  Removed across banks: a head that waits at a busy bank holds back only the requests behind it
  to the same bank, whose order must be kept anyway. A requester still stops when every entry
  of its header buffer holds a waiting request or, for a write, when a write of it already
  waits for that bank in its buffer (a write in the bank's skid entry holds no storage of its
  port: "Throughput of the request register"); the other requesters are not affected.

Response path
-------------

Destination
  For bank ``k``, the destination of ``bank_rsp_i[k]`` is the requester index of
  ``bank_rsp_i[k].src``. A source that names no connected requester (a port at or above
  ``NumPorts``) has no destination: the response is never taken and an assertion fires.

Per-requester arbitration and register
  Requester ``r`` has an ``axl_rr_arb`` over the banks holding a response for it, and a plain
  response register: ``rsp_valid_o[r]`` one cycle after the bank handshake (budget cycle 8).
  Every requester takes a response in the cycle it is valid (the front ends, the prefetcher
  and the maintenance engine hold ``rsp_ready_o`` high), so a skid entry would never hold
  anything: the register loads when it is empty or taken in this cycle, which makes
  ``bank_rsp_ready_o`` depend on ``rsp_ready_i`` (a constant at the top level).
  A port's register holds the whole response; the prefetcher's and the maintenance engine's
  hold every field but ``rdata`` and ``poison`` (``xbar_rsp_meta_t``, 17 bits), and their
  ``rsp_o`` has those two fields zero.
  ``bank_rsp_ready_o[k]`` is the grant of ``k`` by its destination's arbiter and that
  requester's register being empty or taken. A bank that loses arbitration holds its response
  (the bank's response queue absorbs it). Round robin bounds the wait of a bank at
  ``NumBanks - 1`` transfers to the requester.

Ordering
--------

- Requests of one requester to one bank: the requester issues them in order; each enters
  the order queue of that requester and bank (or passes it while it is empty), a FIFO of
  buffer indices, and then that bank's request register, a FIFO of two entries. Order is
  kept; ``a_order`` in ``axl_xbar_voq`` checks every transfer against a record of the
  accepted requests.
- Requests of one requester to different banks may be transferred in any order. Nothing
  relies on that order: each bank orders its own lines, the front end's write response waits
  for every line's acknowledgement and its reorder buffer orders read data, and the
  maintenance barrier (``AXL_OP_SYNC``) is sent to every bank behind that bank's own
  requests.
- Responses of one bank to one requester: the bank emits them in order and each passes the
  requester's response register in order. Order is kept.
- There is no ordering between banks or between requesters; the front end's reorder buffer
  restores the AXI order per ID.

Queues, backpressure, reset
---------------------------

.. list-table::
   :header-rows: 1

   * - Storage
     - Depth
     - Full or stalled behaviour
   * - input register of the prefetcher and of the maintenance engine (``axl_spill_reg``)
     - 2
     - no ``req_ready_o`` for that requester
   * - header buffer per requester, shared by its banks (entries with a free vector; an
       ``axl_fifo`` of entry indices per bank keeps each bank's order)
     - ``PortBufDepth`` (port), ``AuxBufDepth`` (prefetcher, maintenance engine)
     - no ``req_ready_o`` for any request of that requester
   * - data slot per port and bank
     - 1
     - no ``req_ready_o`` for an operation with data to that bank (the slot holds the data of
       a stored request)
   * - request register per bank (``axl_xbar_stage``)
     - 2
     - the bank's arbiter transfers nothing; the queue heads wait
   * - response register per requester (a valid flop and an ``axl_cg_reg``, loaded when empty
       or taken)
     - 1
     - no ``bank_rsp_ready_o`` for that requester; the banks hold their responses

No queue depends on another: a buffer entry drains only into its bank's request register, a
request register only into its bank and a response register only into its requester, so the crossbar
adds no cycle in the dependency chain between requests and responses and cannot deadlock by itself.

Reset: the spill registers' occupancy, the order queues' pointers and counts, the buffers'
free vectors (every entry free), the data slots' busy flags, the arbiters' round-robin masks
and the credits are reset (credits to zero: the first request reloads them). Payload registers
are not reset. ``req_ready_o`` is the OR of a buffer's free vector and the inverse of a data
slot's busy flag (flops), the slot selected by the request's bank and operation;
``bank_rsp_ready_o`` is an arbiter grant ANDed with a flop; no valid depends on a ready.

Errors
------

The crossbar creates no error response. A request with ``bank_valid`` and a bank at or beyond
``NumBanks`` uses the low bank-select bits (an assertion flags it); a response naming an
unconnected source stalls that bank (an assertion flags it).

Timing
------

Cycle 2 from the front end's request register, whose bank index, operation, QoS and valid are
flops: the OR of the buffer's free vector and the data slot's busy flag (a 4-to-1 select and
an AND), the pass-through of an empty order queue, then the arbiter (the reload test beside the
credit shift, the QoS compare matrix of 4-bit compares, the logarithmic round-robin search), the
one-hot grant into the AND-OR selection of the 96-bit header over the ``NumReq`` heads and of
the 640-bit data part over the ``NumPorts`` ports (each port's data a 2-to-1 select of its slot
and its input, the "carries data" flag of each head decoded before the grant) and the header
entries' input multiplexer (A: the granted request or B's, a 2-to-1 select; B: the granted
request). A stored head is the buffer entry named by the order queue's head: the queue's
head index, a ``BufDepth``-to-1 select of flops, then a ``BufDepth``-to-1 select of the 96
header bits. The two selects are in series with the arbiter: the head's ``qos`` enters the
arbiter's QoS compare, and its ``op`` the per-port "carries data" decode of the data
selection (the arbiter's valid inputs are the order queues' counts and the input's valid). In
parallel the grant pops the order queue, releases the entry and frees the data slot. Every
accepted request is written into the lowest free entry (a priority encoder over the free
vector) and every accepted operation with data into its bank's data slot; only a stored one
takes the entry or holds the slot, so the clock-gate enables of the entries and slots depend
on flops and the input's valid, not on a grant. ``req_ready_o`` depends on no grant.

``make synth-units SYNTH_UNITS=xbar`` (Gateway; stock synthesis step, then OpenSTA for setup at
the slow corner and hold at the fast corner, 2 ns clock, no wire delay; flow settings in
"Synthesis and static timing"; clock gates mapped onto the platform's ICG). The first three
rows were timed with 400 ps input and output delays on every port: before the narrowing of this
section's structure, after it with one data register per bank, and with a data register for
each entry of the request register. The last three were timed with the port constraints of
"Synthesis and static timing", section "Constraints" (600 ps outside the ports of the
crossbar's combinational paths, 1,000 ps outside every other port, minimum delays of 32 ps at
the inputs and -35 ps at the outputs for hold): header queues of two entries per bank (RTL of
commit ``148cdd4``), the shared header buffer with the entries' enables decided by the grant
(``8d3667d``), and the structure this document describes (``843c07c``):

.. list-table::
   :header-rows: 1

   * - Crossbar
     - Cells
     - Flops
     - Area (um2)
     - Worst setup slack
     - Register to register
     - Hold
   * - request registers and input registers of the whole record, queues of the whole header
       for every requester, response registers of the whole record
     - 157,439
     - 27,914
     - 22,389
     - +643.3 ps
     - +959.5 ps
     - +35.3 ps
   * - narrow auxiliary records, one data register per bank (the skid entry's data left in
       its port's slot), clock-gated data slots and request registers
     - 99,266
     - 22,570
     - 15,653
     - +734.4 ps
     - +1,086.4 ps
     - +35.3 ps
   * - header queues of two entries per requester and bank (as the row above, with a data
       register for each of the two entries)
     - 111,892
     - 25,114
     - 17,194
     - +684.8 ps
     - +997.6 ps
     - +35.3 ps
   * - the same header queues, with the request command record shared with the front end and
       the bank, response registers of one entry and the scan test-mode input; the present
       port constraints
     - 91,844
     - 22,926
     - 14,867
     - +301.9 ps
     - +1,095.6 ps
     - +11.9 ps
   * - a header buffer per requester shared by its banks (16 entries per port, 8 for the
       prefetcher and the maintenance engine) and an order queue of entry indices per bank,
       the entries' clock-gate enables decided by the bank's grant; the present port
       constraints
     - 141,293
     - 27,486
     - 20,795
     - +232.4 ps
     - +688.9 ps
     - +11.9 ps
   * - this document: as the row above, every accepted request written into the lowest free
       entry and every accepted operation with data into its slot (enables without the grant)
     - 139,826
     - 27,486
     - 20,786
     - +201.9 ps
     - +763.7 ps
     - +11.9 ps

Worst setup paths: first row, port 1's ``req_i.op`` through its pass-through request and bank 0's
arbiter into bank 0's request register (14 logic levels), register to register the maintenance
engine's input register into the same request register; second row, ``bank_rsp_i`` of bank 1 into
``bank_rsp_ready_o[3]`` (the response path, input to output, 10 logic levels), register to register
the maintenance engine's input register into bank 1's data register (12 logic levels); third row,
port 2's ``req_i`` into an entry of its header queue for bank 1 (13 logic levels), register to
register the maintenance engine's input register into the same queue entry (13 logic levels); fourth
row, ``bank_rsp_valid_i`` of bank 2 into ``bank_rsp_ready_o[3]`` (the response path, 9 logic
levels), the worst endpoint fed from a port's request +585.3 ps (port 1's ``req_i`` into the
clock-gate enable of a header queue entry, 11 logic levels), register to register the maintenance
engine's input register (its bank index) into bank 1's arbiter credits (13 logic levels); this
document, port 2's ``req_i.op`` into the clock-gate enable of entry 4 of the maintenance engine's
header buffer (17 logic levels: the operation decides the port's acceptance and its valid at a
bank's arbiter, whose grant decides whether the maintenance engine's request for that bank passes
through or is stored into its lowest free entry), register to register the read pointer of port 2's
order queue for bank 3 into a free flop of the maintenance engine's buffer (18 logic levels: the
head's entry index, a 16-to-1 select of the order queue; the head's QoS, a 16-to-1 select of the
buffer; bank 3's arbiter; its grant to the maintenance engine, which releases the entry that its own
head names). The stored head's selection is thus in series with the arbiter's QoS compare, not only
beside its valid inputs. This document (the last row): port 0's ``req_i`` (its operation) through
bank 0's arbiter, whose grant decides whether port 1's request for bank 0 passes through or is
stored, into the clock-gate enable of an entry of port 1's order queue for bank 0 (17 logic
levels; the order queue's push is the store decision, which needs the grant); register to register
the read pointer of port 2's order queue for bank 2 through the head's selection and bank 2's
arbiter into bank 2's request register data (17 logic levels). The grant no longer reaches the
buffer entries' and data slots' clock-gate enables (the fifth row's worst path), which raised the
register-to-register slack by 74.8 ps; the worst setup slack moved to the order queues' entry
enables, 30.5 ps below the fifth row's worst. No failing endpoint in any run. Hold in the last
three rows: the request register's header flop straight into ``bank_req_o`` against the -35 ps
minimum output delay (register to register +35.3, +34.9 and +35.3 ps).

From the first row to the second the flops removed are the request registers' second data entry
(2,560), the data part of the auxiliary response registers (2,080) and the header bits the auxiliary
input registers and queues do not need (720); the cells removed are mostly their enable multiplexers
and the selection logic of those bits, and the enable multiplexers of the data slots and request
registers, now clock-gated (28 ICG cells). From the second row to the third the skid entries' data
registers add 2,560 flops and the skid entries' source records, removed, take 16 away (2,544 more in
all); the cells grow by 12,626, 4 of them ICG cells (32 in all). That difference was not broken down
further; it contains the new flops, the 2-to-1 select of A's data input and the drive of the data
selection into two registers. From the third row to the fourth the flops removed are mostly the
response registers' second entries (2,182); the cells were not broken down further. From the fourth
row to the fifth the flops added are the eight more header entries per port (3,072), the order
queues' entry indices (1,216), their wider pointers and counts (192) and the free vectors (80),
4,560 in all; the cells grow by 49,449, 288 of them ICG cells (378 in all: 256 gate the ports' 4-bit
order-queue entries, one each, and 32 the added header entries). The rest was not broken down
further; it contains the head selection of every requester and bank (the entry index and the 96-bit
header, each a 16-to-1 select for a port and an 8-to-1 select for the auxiliary requesters), the
allocation and release decode and the order queues' entry enables. In the fifth row against the
fourth the register-to-register slack is 406.7 ps lower, and every request-path endpoint group fed from the
ports' inputs lost 159 to 380 ps (into the request registers' headers +589.5 to +311.5 ps, into the
ports' own entries +585.3 to +267.1 ps, into the auxiliary requesters' entries +612.4 to +232.4 ps,
into the data slots' clock-gate enables +591.5 to +432.0 ps), with five to six more logic levels
between the port's acceptance and the grant; the cause of that input-path loss was not isolated
further. The response path is about the same (+301.9 and +315.5 ps). Wire delay of the 640-bit
selection across four banks and of the header buffers' selects remains the open risk (no placement
run).

Cycle 8: a 3-bit source decode, a round-robin arbiter over at most four banks and a 4-to-1
multiplexer of 537 bits (17 bits for the prefetcher and the maintenance engine).

Area: the storage tables above (24,696 payload bits on the Gateway request path, 2,182 in the
response registers), plus about 620 control flops (order-queue pointers and counts, 288; free
vectors, 80; slot busy bits, 16; 7-bit credits, 168; round-robin masks, 48; the spill
registers' occupancy). Against the header queues of two entries per bank (the fourth row of the
table) the shared header buffers cost 47,982 cells and 5,919 um2 of Gateway's crossbar (the last
row), most of it the head selection of each requester and bank; Controller builds neither.

Assertions
----------

Parameter checks: a legal ``Cfg``; at most four banks and four ports; the hash window inside the
address. Concurrent (Verilator with ``--assert``):

- ``a_req_gnt_onehot``, ``a_rsp_gnt_onehot``: every arbiter grant is one-hot or zero;
  ``a_req_gnt_no_req``, ``a_rsp_gnt_no_req``: only requesting inputs are granted;
  ``a_req_gnt_valid``: a bank arbiter grants whenever a head targets the bank;
- ``a_req_take_no_head``: a queue is popped only with a head;
- in ``axl_xbar_voq``: ``a_queue_bound`` (an order queue holds at most ``BufDepth``),
  ``a_push_refused`` (an accepted request always enters its order queue), ``a_alloc_free``
  (every accepted request, a passing one too, is written into an entry that is free), ``a_alloc_onehot`` (one entry written per
  cycle at most), ``a_release_one`` (no two banks release one entry in a cycle),
  ``a_release_busy`` (a released entry was not free), ``a_entries_conserved`` (free entries
  plus the indices held by the order queues equal ``BufDepth``), ``a_order`` (the request
  taken by bank ``k`` is the oldest accepted for ``k``), ``a_slot_held`` (the requests waiting
  for a bank hold at most one operation with data), ``a_slot_owner`` (a slot is busy exactly
  while an operation with data of this requester waits for its bank), ``a_slot_overwrite``
  (a slot is loaded, by a passing operation with data too, only when free), ``a_release_free``,
  ``a_release_write`` (a slot is freed only when busy, and not in the cycle it is held), ``a_one_push``, ``a_data_op_no_slot`` (the prefetcher and the maintenance engine issue no
  data operation), ``a_aux_hdr`` (an auxiliary
  header has only the fields its buffer stores), ``a_out_stable`` (the header, and the data of a
  head with data), ``a_in_stable``; cover points ``c_pass_waiting`` (a request passes while
  another bank's queue waits), ``c_two_banks``, ``c_data_stored``, ``c_refused``,
  ``c_buf_full`` (every entry holds a request), ``c_bank_deep`` (one bank's requests hold more
  than half of the entries);
- in ``axl_xbar_stage``: ``a_b_without_a``, ``a_gnt_onehot``, ``a_gnt_valid``, ``a_aux_data``
  (no auxiliary request carries data), ``a_data_src_op`` (the per-port data decode selects a
  port only for a granted operation with data), ``a_b_no_data`` and ``a_out_no_data`` (an
  operation without data has its data part zero in the skid entry and at the output),
  ``a_out_stable``; cover point ``c_b_data`` (an operation with data moves from the skid entry
  to the output entry with its data);
- in ``axl_qos_wrr_arb``: ``a_starve_bound`` (the bound above, per requester),
  ``a_credit_bound`` (no count above 120), ``a_gnt_no_credit``, ``a_no_idle``;
- ``a_rsp_one_dest``: every bank response has exactly one destination requester;
  ``a_rsp_one_taker``: it is taken by at most one requester; ``a_rsp_ready_valid``: a bank is
  never told ready without a response;
- ``a_req_src``: a request's ``src`` names the requester it is connected as;
  ``a_req_bank_range``: an explicit bank is below ``NumBanks``; ``a_aux_fields``: a request of
  the prefetcher or the maintenance engine equals the request rebuilt from its ``xbar_aux_t``
  fields and its source; ``a_port_bank_valid``: a port
  request carries its bank; ``a_port_bank_hash``: for a cacheable port request (read, write,
  atomic) that bank is the hash of its line;
- handshake stability on every interface: ``a_req_stable`` and ``a_bank_rsp_stable`` check the
  neighbours, ``a_bank_req_stable`` and ``a_rsp_stable`` the crossbar;
- ``a_known_ctrl``: valids and readies are never X outside reset.
