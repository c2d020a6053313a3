Integration guide
=================

This guide is for the SoC integrator of this version of Axial-L2C, a pre-release (it does not
yet pass the layout sign-off, ``doc/known_issues.rst``): what the block does and where it sits,
its parameters, the attributes of its interfaces, every signal, clocks and resets, the
constraints, the SRAM macros, test, the programmers' sequences, error handling and what has been
run. The register map is in the register document; the architecture specification and the
unit documents define the behaviour this guide summarizes.

.. contents::
   :local:

Features and system placement
-----------------------------

Axial-L2C is a non-blocking, banked, write-back shared L2 system cache of 16 KiB to 1 MiB with
one to four AXI4 subordinate ports (AMBA 5 atomics, exclusive accesses), one or two AXI4 manager
ports, an APB4 register port in its own clock domain and two level interrupts. It is the point
of coherence below the L1 caches; L1 coherence is kept by software. Every access through it is
cacheable: device and other non-memory address ranges must be routed around it by the
interconnect, since the cache would allocate, merge and write back their accesses.

::

    core 0..3 L1   DMA   accelerator          APB requester (system bus bridge)
        |           |        |                        | pclk_i
    +---------------------------------+               |
    |  interconnect: memory ranges    |---- device ranges (never through the cache)
    +---------------------------------+               |
      | s_axi port 0 .. NumPorts-1  (clk_i)           |
    +---------------------------------------------------+
    |                    axl_l2c                        |--- irq_err_o, irq_maint_o
    +---------------------------------------------------+
      | m_axi port 0 .. NumMemPorts-1  (clk_i)
    +---------------------------------+
    |   DRAM controller (accepts WRAP)|
    +---------------------------------+

The design is ``rtl/axl.f`` (paths relative to the repository root, ``+incdir+rtl/include``);
the top level is ``axl_l2c``. For the ASAP7 layout flow, read ``rtl/common/asap7/asap7.f``
first and define ``AXL_ASAP7``: the RAM wrappers then map every array over their flop limit onto
the platform's SRAM macros, and the clock-gate wrapper instantiates the platform's integrated
clock gate ``ICGx1_ASAP7_75t_R`` with its test enable ``SE`` on ``test_mode_i`` (black-box
module in ``rtl/common/asap7``; the flow settings are in ``syn/flow.mk``). Without ``AXL_ASAP7`` the RAMs are flops behind the same
wrappers and the clock gate is a behavioural latch gate (simulation) or a black box (plain
elaboration): a port to another library replaces the wrappers in ``rtl/common``, nothing else.

Parameters
----------

Every parameter is checked at elaboration: an illegal set stops elaboration with a message
``Axial-L2C parameter check <name> failed: <rule>`` from the top level, where ``<name>`` is the
check of the table below. It is the first error and the only message of a unit-level source:
when a top-level check fails, the top level builds every unit with a legal stand-in
configuration instead of the parameters (each parameter at its nearest legal value, at least
two prefetch streams, then the
cross rules met by raising ``NumBanks`` to ``NumMemPorts``, ``CacheBytes`` to 16 sets per bank,
``PfBudget`` to ``NumStreams`` and lowering ``NumParts`` to ``NumWays``), so no unit check and no
elaboration error inside a unit follows; the units' own checks stay in place for a unit used on
its own. An illegal set that violates several rules prints one message per violated rule, all
from the top level. Where an impossible count or width shapes the top level's own ports (for
example ``NumPorts=0`` or ``PortDataW=32``), Verilator's ``-Wall`` also reports those port
declarations or connections of the top level (``ASCRANGE``, ``WIDTHEXPAND`` warnings). ``make
test`` runs every case of ``dv/tests/cases/cfg_checks.list`` (``dv/scripts/cfg_check.sh``):
each legal set must elaborate in slang; each illegal set must stop with the named check as the
first error of slang (at its default error limit) and of Verilator (``--lint-only`` with the
simulation builds' warning options), with no message of either tool that names a file other
than ``rtl/top/axl_l2c.sv``. A fallback check ``gen_chk_legal`` fires only for a set that passes
every named check and is still rejected by ``axl_pkg::cfg_legal`` (a rule missing from the
table).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Gateway
     - Controller
     - Legal values and cross rules
     - Check
   * - ``NumPorts``
     - 4
     - 2
     - 1 to 4
     - ``gen_chk_num_ports``
   * - ``PortDataW``
     - 128
     - 64
     - 64, 128 (one width for all subordinate ports)
     - ``gen_chk_port_data_w``
   * - ``NumMemPorts``
     - 2
     - 1
     - 1, 2; not more than ``NumBanks``
     - ``gen_chk_num_mem_ports``, ``gen_chk_mem_vs_banks``
   * - ``MemDataW``
     - 128
     - 64
     - 64, 128
     - ``gen_chk_mem_data_w``
   * - ``CacheBytes``
     - 1048576
     - 16384
     - power of two, 16 KiB to 1 MiB; ``CacheBytes / (64 * NumBanks * NumWays)`` at least 16
       sets per bank (and a power of two)
     - ``gen_chk_cache_bytes``, ``gen_chk_sets``
   * - ``NumBanks``
     - 4
     - 1
     - 1, 2, 4
     - ``gen_chk_num_banks``
   * - ``NumWays``
     - 16
     - 4
     - 4, 8, 16
     - ``gen_chk_num_ways``
   * - ``NumMshr``
     - 16
     - 4
     - 2 to 16 per bank
     - ``gen_chk_num_mshr``
   * - ``NumWb``
     - 8
     - 2
     - 2 to 8 per bank
     - ``gen_chk_num_wb``
   * - ``NumStreams``
     - 16
     - 2
     - 1 to 16
     - ``gen_chk_num_streams``
   * - ``PfBudget``
     - 64
     - 8
     - 1 to 64; at least ``NumStreams`` (one line per stream)
     - ``gen_chk_pf_budget``, ``gen_chk_pf_budget_streams``
   * - ``NumParts``
     - 8
     - 2
     - 1 to 8; not more than ``NumWays``
     - ``gen_chk_num_parts``

The line is 64 bytes, addresses are 40 bits, IDs 6 bits on every port (package ``axl_pkg``:
``AddrW``, ``IdW``, ``MemIdW``, ``UserW`` = 5, ``AtopW`` = 6, ``ApbAddrW`` = 12). The test
suite also runs a third point (smoke: 3 ports of 64 bits, one 128-bit manager port, 64 KiB, 2
banks of 8 ways, 8 MSHRs, 4 write-back entries, 4 streams, a 16-line budget, 4 partitions) and
two test-only points of ``cfg.mk``.

Interface attributes
--------------------

Subordinate ports (``s_axi_*``, AXI4 with AMBA 5 atomics)
  - Acceptance capability: with responses held off (R and B ready low), a port accepts 34
    single-beat reads (32 reads outstanding, of any length, plus two whose beats wait in the R
    output FIFO) and 21 writes (16 write entries, the burst being assembled and four AWs in the
    AW queue) before ``arready``/``awready`` fall (front-end document, "Queues and depths"). With
    responses taken, 32 reads and 16 writes are outstanding per port, as specified.
  - IDs: 6 bits; responses stay in order within an ID and reorder across IDs, separately for
    reads and writes.
  - Bursts: INCR of 1 to 256 beats and WRAP of 2, 4, 8 or 16 beats, narrow and unaligned
    transfers, any ``AxSIZE`` up to the port width. A FIXED or reserved burst, a WRAP burst of
    another length or unaligned to its size, ``AxSIZE`` wider than the port and an INCR burst that
    crosses a 4 KiB boundary are answered SLVERR (front-end document, "Read path", "Checks
    and decode", and "Errors").
  - Exclusive accesses: eight reservations per port; EXOKAY or OKAY as AXI specifies.
  - Atomics: AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare on ``AWATOP``, executed in the
    banks (bank document, "Atomics").
  - ``AxCACHE``: ``AWCACHE[3]`` (write-allocate) selects whether a write miss allocates; the
    other bits are carried but change nothing: every access is cacheable.
  - ``AxPROT``: carried to the refill of a miss (``m_axi_arprot_o``); no protection check.
  - ``AxQOS``: the requester's share at each bank, ``max(1, PORT_WEIGHT) << AxQOS[3:2]`` credits
    per round, and the order within a round (crossbar document, "QoS and bandwidth share").
  - ``AxUSER`` (5 bits): ``[2:0]`` partition ID (at or above ``NumParts`` counts as partition 0);
    ``[4:3]`` prefetch hint ``axl_pf_hint_e``: ``00`` normal (train the stream detector,
    prefetch at the adaptive depth), ``01`` none (neither train nor prefetch), ``10`` aggressive
    (a new stream starts at the maximum depth), ``11`` reserved (treated as normal). A requester
    that cannot drive ``AxUSER`` ties it to 0 (partition 0, normal hint), or software sets its
    port's default partition and hint in ``PORT_USERn`` with ``EN`` = 1, which then replaces
    ``AxUSER`` for every request of that port.
  - Responses: SLVERR on uncorrectable data (the beats that overlap a poisoned 64-bit word) and
    on the request checks above; DECERR on a scratchpad slot outside the scratchpad ways.

Manager ports (``m_axi_*``, AXI4)
  - Issuing capability: reads, one per MSHR of the served banks (Gateway 32 per manager port,
    Controller 4); writes, ``max(NumMshr, NumWb)`` per served bank up to 32 per manager port
    (Gateway 32, Controller 4) (memory-side manager document, "Files and parameters").
  - IDs: 6 bits, each unique while outstanding (bank and MSHR index on AR, bank and write-back
    record on AW); the memory may reorder freely across IDs.
  - Bursts emitted: refills are WRAP bursts of one line (4 beats of 128 bits or 8 of 64),
    starting at the beat of the critical word, ``ARCACHE`` = 0011 (normal non-cacheable
    bufferable), ``ARPROT``/``ARQOS`` of the request that missed; write-backs are INCR bursts of
    one whole line, ``AWCACHE`` = 0011, ``AWPROT``/``AWQOS`` from the register ``WB_ATTR``; the
    strobes are those of the line's written bytes (all set for an evicted line, the write's own
    strobes for a write miss that does not allocate). No FIXED burst, no exclusive access (``AxLOCK`` = 0), no atomic. The
    memory must accept WRAP bursts.
  - Poison: ``m_axi_wuser_o``/``m_axi_ruser_i`` carry one poison bit per 64-bit word of a beat
    (below).
  - Manager ``m`` serves the banks ``k`` with ``k mod NumMemPorts = m``.

APB4 register port
  ``PADDR[11:0]``: a 4 KiB window of 32-bit registers; an access with ``PADDR[1:0]`` not zero,
  to an offset outside the map or against a field rule answers PSLVERR (register document,
  "Access rules and errors"). ``PSTRB`` selects the bytes written. ``PPROT`` is not checked. One
  access is in flight at a time; it completes only while ``clk_i`` runs (below).

Interrupts
  ``irq_err_o`` and ``irq_maint_o``: active-high levels in the ``clk_i`` domain, from
  ``IRQ_STATUS & IRQ_ENABLE``; they fall when software clears the status bits.

Signal table
------------

Every port of ``axl_l2c`` in declaration order: direction, packed dimensions as declared
(``NumPorts`` and ``NumMemPorts`` outermost; constants of ``axl_pkg`` above), clock domain
(``async``: asynchronous reset input; ``static``: set before a test and held, never
synchronized) and the tie-off of an input a requester or system does not
drive (``connect``: must be connected; ``open``: an output that may stay unconnected). ``make
lint`` checks this table against the top level's port list (``lint/signal_table.py``): names,
order, directions and dimensions.

.. signal-table-start

.. csv-table::
   :header: Signal; Dir; Width; Domain; Tie-off; Function
   :delim: ;
   :widths: 22 5 30 8 12 23

   ``clk_i``; in; ``1``; clock; connect; cache clock
   ``rst_ni``; in; ``1``; async; connect; async, active low
   ``test_mode_i``; in; ``1``; static; 0; scan test mode: clock gates on, reset synchronizers bypassed
   ``s_axi_awvalid_i``; in; ``[NumPorts-1:0]``; clk_i; 0; AW valid
   ``s_axi_awready_o``; out; ``[NumPorts-1:0]``; clk_i; open; AW ready
   ``s_axi_awid_i``; in; ``[NumPorts-1:0][IdW-1:0]``; clk_i; 0; AW ID
   ``s_axi_awaddr_i``; in; ``[NumPorts-1:0][AddrW-1:0]``; clk_i; 0; AW address
   ``s_axi_awlen_i``; in; ``[NumPorts-1:0][7:0]``; clk_i; 0; AW burst length - 1
   ``s_axi_awsize_i``; in; ``[NumPorts-1:0][2:0]``; clk_i; 0; AW log2 bytes/beat
   ``s_axi_awburst_i``; in; ``[NumPorts-1:0][1:0]``; clk_i; 1 (INCR); AW burst type
   ``s_axi_awlock_i``; in; ``[NumPorts-1:0]``; clk_i; 0; AW exclusive
   ``s_axi_awcache_i``; in; ``[NumPorts-1:0][3:0]``; clk_i; 0; AW cache attributes, bit 3 write-allocate
   ``s_axi_awprot_i``; in; ``[NumPorts-1:0][2:0]``; clk_i; 0; AW protection
   ``s_axi_awqos_i``; in; ``[NumPorts-1:0][3:0]``; clk_i; 0; AW QoS
   ``s_axi_awuser_i``; in; ``[NumPorts-1:0][UserW-1:0]``; clk_i; 0; partition ID [2:0], prefetch hint [4:3]
   ``s_axi_awatop_i``; in; ``[NumPorts-1:0][AtopW-1:0]``; clk_i; 0; AW atomic type
   ``s_axi_wvalid_i``; in; ``[NumPorts-1:0]``; clk_i; 0; W valid
   ``s_axi_wready_o``; out; ``[NumPorts-1:0]``; clk_i; open; W ready
   ``s_axi_wdata_i``; in; ``[NumPorts-1:0][PortDataW-1:0]``; clk_i; 0; W data
   ``s_axi_wstrb_i``; in; ``[NumPorts-1:0][PortStrbW-1:0]``; clk_i; 0; W byte strobes
   ``s_axi_wlast_i``; in; ``[NumPorts-1:0]``; clk_i; 1; W last beat
   ``s_axi_bvalid_o``; out; ``[NumPorts-1:0]``; clk_i; open; B valid
   ``s_axi_bready_i``; in; ``[NumPorts-1:0]``; clk_i; 1; B ready
   ``s_axi_bid_o``; out; ``[NumPorts-1:0][IdW-1:0]``; clk_i; open; B ID
   ``s_axi_bresp_o``; out; ``[NumPorts-1:0][1:0]``; clk_i; open; B response
   ``s_axi_arvalid_i``; in; ``[NumPorts-1:0]``; clk_i; 0; AR valid
   ``s_axi_arready_o``; out; ``[NumPorts-1:0]``; clk_i; open; AR ready
   ``s_axi_arid_i``; in; ``[NumPorts-1:0][IdW-1:0]``; clk_i; 0; AR ID
   ``s_axi_araddr_i``; in; ``[NumPorts-1:0][AddrW-1:0]``; clk_i; 0; AR address
   ``s_axi_arlen_i``; in; ``[NumPorts-1:0][7:0]``; clk_i; 0; AR burst length - 1
   ``s_axi_arsize_i``; in; ``[NumPorts-1:0][2:0]``; clk_i; 0; AR log2 bytes/beat
   ``s_axi_arburst_i``; in; ``[NumPorts-1:0][1:0]``; clk_i; 1 (INCR); AR burst type
   ``s_axi_arlock_i``; in; ``[NumPorts-1:0]``; clk_i; 0; AR exclusive
   ``s_axi_arcache_i``; in; ``[NumPorts-1:0][3:0]``; clk_i; 0; AR cache attributes
   ``s_axi_arprot_i``; in; ``[NumPorts-1:0][2:0]``; clk_i; 0; AR protection
   ``s_axi_arqos_i``; in; ``[NumPorts-1:0][3:0]``; clk_i; 0; AR QoS
   ``s_axi_aruser_i``; in; ``[NumPorts-1:0][UserW-1:0]``; clk_i; 0; partition ID [2:0], prefetch hint [4:3]
   ``s_axi_rvalid_o``; out; ``[NumPorts-1:0]``; clk_i; open; R valid
   ``s_axi_rready_i``; in; ``[NumPorts-1:0]``; clk_i; 1; R ready
   ``s_axi_rid_o``; out; ``[NumPorts-1:0][IdW-1:0]``; clk_i; open; R ID
   ``s_axi_rdata_o``; out; ``[NumPorts-1:0][PortDataW-1:0]``; clk_i; open; R data
   ``s_axi_rresp_o``; out; ``[NumPorts-1:0][1:0]``; clk_i; open; R response
   ``s_axi_rlast_o``; out; ``[NumPorts-1:0]``; clk_i; open; R last beat
   ``m_axi_awvalid_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; AW valid
   ``m_axi_awready_i``; in; ``[NumMemPorts-1:0]``; clk_i; connect; AW ready
   ``m_axi_awid_o``; out; ``[NumMemPorts-1:0][MemIdW-1:0]``; clk_i; open; AW ID
   ``m_axi_awaddr_o``; out; ``[NumMemPorts-1:0][AddrW-1:0]``; clk_i; open; AW address
   ``m_axi_awlen_o``; out; ``[NumMemPorts-1:0][7:0]``; clk_i; open; AW burst length - 1
   ``m_axi_awsize_o``; out; ``[NumMemPorts-1:0][2:0]``; clk_i; open; AW log2 bytes/beat
   ``m_axi_awburst_o``; out; ``[NumMemPorts-1:0][1:0]``; clk_i; open; INCR on every write-back
   ``m_axi_awlock_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; AW exclusive (0)
   ``m_axi_awcache_o``; out; ``[NumMemPorts-1:0][3:0]``; clk_i; open; 0011 on every write-back
   ``m_axi_awprot_o``; out; ``[NumMemPorts-1:0][2:0]``; clk_i; open; AW protection
   ``m_axi_awqos_o``; out; ``[NumMemPorts-1:0][3:0]``; clk_i; open; AW QoS
   ``m_axi_wvalid_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; W valid
   ``m_axi_wready_i``; in; ``[NumMemPorts-1:0]``; clk_i; connect; W ready
   ``m_axi_wdata_o``; out; ``[NumMemPorts-1:0][MemDataW-1:0]``; clk_i; open; W data
   ``m_axi_wstrb_o``; out; ``[NumMemPorts-1:0][MemStrbW-1:0]``; clk_i; open; W byte strobes
   ``m_axi_wlast_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; W last beat
   ``m_axi_wuser_o``; out; ``[NumMemPorts-1:0][MemPoisonW-1:0]``; clk_i; open; poison per 64-bit word of the beat
   ``m_axi_bvalid_i``; in; ``[NumMemPorts-1:0]``; clk_i; connect; B valid
   ``m_axi_bready_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; B ready
   ``m_axi_bid_i``; in; ``[NumMemPorts-1:0][MemIdW-1:0]``; clk_i; connect; B ID
   ``m_axi_bresp_i``; in; ``[NumMemPorts-1:0][1:0]``; clk_i; connect; B response
   ``m_axi_arvalid_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; AR valid
   ``m_axi_arready_i``; in; ``[NumMemPorts-1:0]``; clk_i; connect; AR ready
   ``m_axi_arid_o``; out; ``[NumMemPorts-1:0][MemIdW-1:0]``; clk_i; open; AR ID
   ``m_axi_araddr_o``; out; ``[NumMemPorts-1:0][AddrW-1:0]``; clk_i; open; AR address
   ``m_axi_arlen_o``; out; ``[NumMemPorts-1:0][7:0]``; clk_i; open; AR burst length - 1
   ``m_axi_arsize_o``; out; ``[NumMemPorts-1:0][2:0]``; clk_i; open; AR log2 bytes/beat
   ``m_axi_arburst_o``; out; ``[NumMemPorts-1:0][1:0]``; clk_i; open; WRAP on every refill
   ``m_axi_arlock_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; AR exclusive (0)
   ``m_axi_arcache_o``; out; ``[NumMemPorts-1:0][3:0]``; clk_i; open; 0011 on every refill
   ``m_axi_arprot_o``; out; ``[NumMemPorts-1:0][2:0]``; clk_i; open; AR protection
   ``m_axi_arqos_o``; out; ``[NumMemPorts-1:0][3:0]``; clk_i; open; AR QoS
   ``m_axi_rvalid_i``; in; ``[NumMemPorts-1:0]``; clk_i; connect; R valid
   ``m_axi_rready_o``; out; ``[NumMemPorts-1:0]``; clk_i; open; R ready
   ``m_axi_rid_i``; in; ``[NumMemPorts-1:0][MemIdW-1:0]``; clk_i; connect; R ID
   ``m_axi_rdata_i``; in; ``[NumMemPorts-1:0][MemDataW-1:0]``; clk_i; connect; R data
   ``m_axi_rresp_i``; in; ``[NumMemPorts-1:0][1:0]``; clk_i; connect; R response
   ``m_axi_rlast_i``; in; ``[NumMemPorts-1:0]``; clk_i; connect; R last beat
   ``m_axi_ruser_i``; in; ``[NumMemPorts-1:0][MemPoisonW-1:0]``; clk_i; 0 without poison storage; poison per 64-bit word of the beat
   ``pclk_i``; in; ``1``; clock; connect; APB clock
   ``presetn_i``; in; ``1``; async; connect; APB reset, active low
   ``psel_i``; in; ``1``; pclk_i; 0; select
   ``penable_i``; in; ``1``; pclk_i; 0; access phase
   ``pwrite_i``; in; ``1``; pclk_i; 0; write
   ``paddr_i``; in; ``[ApbAddrW-1:0]``; pclk_i; 0; byte address
   ``pwdata_i``; in; ``[31:0]``; pclk_i; 0; write data
   ``pstrb_i``; in; ``[3:0]``; pclk_i; 0; write strobes
   ``pprot_i``; in; ``[2:0]``; pclk_i; 0; protection
   ``prdata_o``; out; ``[31:0]``; pclk_i; open; read data
   ``pready_o``; out; ``1``; pclk_i; open; ready
   ``pslverr_o``; out; ``1``; pclk_i; open; error
   ``irq_err_o``; out; ``1``; clk_i; open; error log
   ``irq_maint_o``; out; ``1``; clk_i; open; maintenance done

.. signal-table-end

A subordinate port that has no requester is tied off as the table says (valids 0, readies 1);
it then never issues a request.

Clocks and resets
-----------------

``clk_i``
  Cache clock: every port except the APB port (on ``pclk_i``) and the two resets (asynchronous),
  that is the AXI subordinate and manager ports and the interrupts; inside, every unit, the
  register block's register file included (only its APB side and the crossings' APB halves run on
  ``pclk_i``). The specification's clock is 500 MHz on ASAP7; the project has not closed timing
  there. Measured with the present port constraints (``synthesis.rst`` and the README): ``make
  synth SYNTH_TOPS=controller`` on the RTL of commit ``fb0e79e``, the whole Controller top before
  layout, met setup with +136.2 ps at worst (under the project's +200 ps target; earlier mappings
  of the same bank RTL gave negative slack on the MSHR file's refill byte enables) with -9.0 ps
  of hold at the fast corner before hold repair; ``make pnr`` laid out ``maint`` and
  ``mem_mgr`` to the end with no negative slack at either corner and ``pf`` with +172.2 ps of setup at the slow corner; ``xbar`` and ``regs`` did not finish
  detailed routing; the bank and the
  port front ends are not laid out, and no assembled top level has been laid out.
``pclk_i``
  APB clock, 100 MHz in the reference flow, any ratio to ``clk_i`` and any phase. An APB access
  crosses into ``clk_i`` and back (two ``axl_cdc_handshake`` cells), so **``clk_i`` must run for
  an APB access to complete**: with ``clk_i`` stopped, or ``rst_ni`` asserted, ``PREADY`` stays
  low (register document, "Clocks, resets and access timing"). The access takes about 4
  ``pclk_i`` plus 5 ``clk_i`` cycles.
``rst_ni``, ``presetn_i``
  Active low, asserted asynchronously, deasserted synchronously inside the block: ``rst_ni`` by
  one ``axl_rst_sync`` on ``clk_i`` (two flops) at the top level, ``presetn_i`` by one on
  ``pclk_i`` in the register block. Width: assertion takes effect without a clock; a reset
  asserted alone must last longer than three cycles of the other domain's clock, with that clock
  running, so that the crossings' synchronizers see the request and acknowledge levels fall
  (register document, "Resets"). Order: assert both together at power-up and release them in
  either order; the first APB access completes after both are released. ``rst_ni`` alone empties
  the cache (dirty lines are lost) and aborts every transaction in flight, so the requesters and
  the memory controller are reset with it. After ``rst_ni`` is released each bank clears its
  arrays, one (set, way) per cycle: ``Sets * Ways`` cycles (4,096 on Gateway, 256 on Controller);
  requests wait at the banks meanwhile.
Domains
  Two clock domains; the only crossing is the register access, through the two handshake cells
  of ``axl_regs``, whose request and acknowledge levels pass ``axl_sync`` (two flops). Every
  other port is synchronous to ``clk_i``. The clock gates inside (``axl_clk_gate``) gate
  ``clk_i`` only.

Constraints
-----------

``syn/integration.sdc`` is the template for the SoC's constraints of this block, written for
OpenSTA (OpenROAD; another tool needs its own forms of ``get_property``, ``get_full_name`` and
``all_registers``), sourced once per instance after the SoC's clocks are defined. The clocks
are the SoC's (``create_clock`` is in the SoC's constraints): the template names the SoC clocks
that reach ``clk_i`` and ``pclk_i`` (``L2C_CORE_CLOCK``, ``L2C_APB_CLOCK``) and takes their
periods. It sets input and output delays per interface as budgets (``L2C_AXI_IN_SHARE`` and
``L2C_AXI_OUT_SHARE`` of the ``clk_i`` period spent outside the block on the AXI ports and the
interrupts, ``L2C_APB_IN_SHARE`` and ``L2C_APB_OUT_SHARE`` of the ``pclk_i`` period on the APB
port) with minimum delays for the hold checks, a false path through the two raw reset pins, the
case analysis ``test_mode_i`` = 0 (both this file and ``syn/constraints.sdc`` time the
functional mode, "Test and DFT"), and the crossing exceptions. These port commands need the
instance as a hierarchy level with pins (``L2C_HIER_PINS`` = 1); with the instance flattened
into the SoC netlist (``L2C_HIER_PINS`` = 0) the template sets the crossing exceptions only and
says that the port commands are left to the SoC's nets. It prints an error and exits the tool
(``exit 1``) when a clock, the instance's pins or a crossing cell's registers are not found, so
that a wrong instance path or an unexpected netlist does not leave it constraining nothing.

Crossings. The exceptions bind the two ``axl_cdc_handshake`` cells of the register block
(``u_regs/i_cdc_req``, the APB request into ``clk_i``; ``u_regs/i_cdc_rsp``, the response back
to ``pclk_i``), not the clock pair, so that other crossings between the same clocks in the SoC
keep their own constraints. The cells' registers are found by the clock at their clock pin and
by the cell's instance path, with the levels joined by ``/`` (hierarchy kept) or ``.``
(flattened by synthesis) in any mix, not by register names, which differ between tools (Yosys
names the capture register ``dst_data_q`` after the net it drives,
``u_regs.i_cdc_req.dst_data_o[3]$_DFFE_PP_``). Between the registers of one cell on its two
clocks run exactly the crossing paths: the held payload into the destination's capture
register, the request level into the first flop of ``u_sync_req``, and the acknowledge level
into the first flop of ``u_sync_ack``. Each takes a data-path maximum delay
(``set_max_delay -ignore_clock_latency``, OpenSTA's datapath-only form) of one period of its
capturing clock, the cell's own rule (``rtl/common/axl_cdc_handshake.sv``: the payload needs a
bound below one destination period): the payload and the request change at the same source
edge, and the destination copies the payload no earlier than its second edge after the one at
which the first synchronizer flop took the request, so a payload path within one destination
period has settled with a destination period to spare for the clock latencies that the bound
leaves out. The bound follows both clocks at any ratio: one ``clk_i`` period for the request's
payload and request level, one ``pclk_i`` period for the response's, and one source period for
each acknowledge. The paths take no hold check (no edge pair to check hold against; the payload
is held by the protocol and a synchronizer resolves a level that changes at its edge).

**Do not declare the two clocks asynchronous with** ``set_clock_groups`` (nor set a false path
between them): in OpenSTA a clock group of any kind removes every path between its clocks, and a
false path outranks any maximum delay, whether set before or after the template, so the
template's maximum delay binds nothing and the crossing paths go untimed, without a message.
The template's maximum delays and hold false paths are the exceptions between these two clocks;
another crossing of the SoC between them takes its own per-path exceptions.

Port budgets. The defaults are the shares the block was signed off with: ``syn/constraints.sdc``
gives every top-level port ``SOC_SHARE`` (20%) of its clock's period outside the block (its
``set_input_delay`` and ``set_output_delay`` on ``apb_in``, ``apb_out``, ``soc_in`` and
``soc_out``), and the block's paths at the ports were timed against the other 80%. What the
template's delays do depends on the run:

- Flat SoC run (the block's netlist inside the SoC's, the instance kept as a hierarchy level
  or not): the delays land on hierarchical pins, which OpenSTA 3.1.0 accepts without a warning
  and which start and end no path; they constrain nothing. The paths through the ports run from
  the SoC's flops to the block's flops and are timed by the SoC's clocks and constraints. The
  integrator times them there (``report_checks -through`` the instance pins) and checks that the
  SoC's part of each path, from its flop's clock pin to an input or from an output to its flop's
  setup, stays within the share: the block's part was signed off against the rest only.
- Hierarchical flow (the block timed on its own as a top design, the SoC top timed with its
  abstract or timing model): the budgets are checks only in the block-level run, on the block's
  ports (``get_ports`` in place of the template's instance pins). The shipped block was signed
  off with ``syn/constraints.sdc``, not with the template; at the SoC top the abstract's arcs are
  timed against the SoC's flops, again by the SoC's own clocks and constraints.

The template's delays count from the clock's ideal edge. ``syn/constraints.sdc`` counts every
port delay from the clock pin of one leaf flop of the block's tree (``-reference_pin``, the
first flop of that clock by name), that is from the clock's arrival at the block's leaves after
clock-tree synthesis. That sign-off assumes that the SoC's flop on the other side of each port
is clocked at the same time as the block's leaf flops: the SoC's clock-tree synthesis must
balance the block's clock insertion delay (from ``clk_i`` and ``pclk_i`` to the block's leaves)
against the SoC's own tree. A block-level run with propagated clocks and delays from the ideal
edge puts the block's whole insertion delay into each input's hold check (``synthesis.rst``,
"Constraints", gives the figures); such a run takes ``-reference_pin`` of a leaf flop's clock
pin, as ``syn/constraints.sdc`` does.

Minimum delays: 32 ps at every input, the smallest clock-to-output of the ASAP7 RVT library's
edge-triggered flops at the fast corner (``DFFHQNx1_ASAP7_75t_R``, ``CLK`` to ``QN``, 32.2 ps),
a safe minimum for any launching flop of that library; the flow does not map that flop, and
the flops of its netlists are slower (``DFFASRHQNx1_ASAP7_75t_R`` 36.5 ps,
``DFFHQx4_ASAP7_75t_R`` 46.2 ps). -35 ps at every output, minus the largest hold time of the
flops the flow maps at the fast corner (``DFFASRHQNx1_ASAP7_75t_R`` 34.6 ps,
``DFFHQx4_ASAP7_75t_R`` 33.8 ps). They are written in picoseconds and scaled by ``L2C_PS`` to
the SoC's time unit; an SoC sets its own flops' figures.

Resets: ``rst_ni`` and ``presetn_i`` go from the pins straight into the reset synchronizers
(``axl_rst_sync``), whose first stage is asynchronous by design; the recovery and removal of
the deassertion are timed at the synchronizers' outputs, so the template sets a false path
through the two pins. ``syn/constraints.sdc`` sets none (``synthesis.rst``, "Constraints").

The block's port paths, as the template's header lists them: on the AXI subordinate ports, B
is registered and AWREADY, WREADY and ARREADY come from registers only, but R is driven through
the R output FIFO, which falls through when empty (from the line storage through the beat
select, or for a bypassed read response from the crossbar's response register through the
bypass's candidate match, in one cycle), and the AR inputs of an idle port pass the AXI checks,
the split contexts' selection and the reorder slot allocation into the line request and bypass
candidate registers in the cycle they arrive; on the manager ports every output is a register
and the inputs pass a few gates into registers; the APB outputs are a few gates of response
select after registers; the interrupts are registers. An SoC that spends more than 20% outside
a port leaves less than the sign-off assumed for these paths and must time them again.

The block's own sign-off constraints are ``syn/constraints.sdc``: 20% of each period outside
each top-level port, the same minimum delays, and four path exceptions and a case analysis
(``synthesis.rst``, "Constraints"): a data-path maximum delay of one ``clk_i`` period (2 ns)
from each clock to the other and a hold false path each way, per clock pair, and
``test_mode_i`` = 0. They are not meant for reuse in an SoC. The template was run in OpenSTA
3.1.0 on the register block's synthesized netlist (RTL of commit ``b9ff956``, Controller,
ASAP7 RVT fast-corner Liberty files), kept as one hierarchy level and flattened into the top,
and on a small design with the register block's two crossings and reset synchronizers
synthesized with the hierarchy kept: every crossing endpoint between the two clocks was a
capture register or a synchronizer's first flop of the two cells, bound to one period of its
capturing clock at three clock ratios, with no hold check; a wrong instance path, crossing cell
name or clock name stopped it with an error; ``set_clock_groups -asynchronous`` left the
crossing paths unconstrained; and the delay set on an instance pin started no path. The
template's copy for the register block took the block's own ports in place of the AXI pins.

SRAM macros
-----------

``make macros`` elaborates each shipped configuration as the layout flow reads it (``SYNTHESIS``,
``AXL_ASAP7``) and counts the platform macros its wrappers instantiate
(``$(BUILD)/macros/<cfg>.txt``). On this version's RTL (``make macros``, all three
configurations; the smoke point takes 197):

.. list-table::
   :header-rows: 1

   * - Macro (ASAP7 platform)
     - Ports
     - Gateway
     - Controller
   * - ``fakeram7_2048x39``
     - one read/write
     - 120
     - 0
   * - ``fakeram7_256x256``
     - one read/write
     - 12
     - 3
   * - ``fakeram7_64x256``
     - one read/write
     - 0
     - 1
   * - ``fakeregfile_128x64``
     - one read, one write
     - 8
     - 0
   * - ``fakeregfile_32x46``
     - one read, one write
     - 334
     - 104
   * - Total
     -
     - 474
     - 108

The macros have no simulation models in the platform; ``rtl/common/asap7`` holds behavioural
models with the same ports for simulation of an ``AXL_ASAP7`` netlist. The Liberty and LEF views
come from the platform (``syn/flow.mk``: ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``).

Test and DFT
------------

The block has one test input, ``test_mode_i`` (1 bit, active high). It prepares the design for
a scan flow: the scan chains themselves (scan flops, scan enable, chain order, compression)
are inserted by the SoC's DFT tool and are not part of the RTL. ``test_mode_i`` is static: it
is set before scan shift starts and held for the whole test, and it is never synchronized. In
functional operation it is 0; an SoC without scan ties it to 0. ``syn/constraints.sdc`` and
``syn/integration.sdc`` time the functional mode only (``set_case_analysis 0`` on
``test_mode_i``); the scan-mode constraints (shift and capture clocks, the test reset) belong
to the SoC's DFT flow.

``test_mode_i = 1`` does two things:

Every clock gate is on
  The clock gates all gate ``clk_i`` (the ``pclk_i`` domain has none). Each
  ``axl_clk_gate`` has its test-enable pin ``test_en_i`` driven by ``test_mode_i``; on ASAP7
  (``AXL_ASAP7``) the gate is the platform's integrated clock gate ``ICGx1_ASAP7_75t_R`` and
  ``test_mode_i`` drives its ``SE`` pin (``ENA`` is the functional enable). The gate passes
  every clock pulse whatever its functional enable, so every flop behind a gate sees every
  rising edge of its clock and is controllable and observable by the scan chains. The test
  enable is taken like the functional enable, while the clock is low.
Every reset synchronizer is bypassed, in both clock domains
  Each ``axl_rst_sync`` drives its output from its input: ``rst_no = rst_ni``, with no clock
  and no synchronizer delay, in both directions. The core domain's reset (``rst_ni``, through
  ``u_rst_sync_core`` of the top level) and the APB domain's reset (``presetn_i``, through
  ``u_regs.i_apb_rst_sync`` of the register block) then reach their flops' asynchronous
  resets straight from the pins, so the tester controls them. The synchronizer flops still
  shift and stay on the scan chain.

Observable effects, cell by cell (what a test of test mode checks), with ``test_mode_i = 1``:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Cell
     - Output in test mode
     - With ``test_mode_i = 0``
   * - ``axl_clk_gate``
     - ``clk_o`` follows ``clk_i`` in every cycle, whatever ``en_i`` (from the first low phase
       of ``clk_i`` with ``test_en_i`` high)
     - ``clk_o`` pulses only in cycles whose ``en_i`` was high in the low phase before
   * - ``axl_cg_reg`` of ``Width`` at least ``MinGateW`` (the gated form)
     - ``q_o`` takes ``d_i`` at every rising edge of ``clk_i``, whatever ``en_i``
     - ``q_o`` takes ``d_i`` only at an edge with ``en_i`` high
   * - ``axl_cg_reg`` narrower than ``MinGateW`` (the enable form; every width under
       ``FORMAL``)
     - unchanged: ``q_o`` takes ``d_i`` only at an edge with ``en_i`` high (no clock gate)
     - the same
   * - ``axl_ram_1p`` and ``axl_ram_2p`` flop forms (arrays kept in flops), words of at least
       4 bits
     - every word takes ``wdata_i`` at every rising edge, whatever ``we_i``, ``req_i`` and the
       address; the read data register takes the word at the read address at every edge
       (``raddr_i``, or ``addr_i`` of ``axl_ram_1p``), whatever ``re_i`` or ``req_i``
     - one word written per write access; read data loaded by a read access
   * - ``axl_fifo``, ``axl_spill_reg``, ``axl_fifo_ram`` (their ``axl_cg_reg`` groups)
     - each storage group of at least 4 bits takes its data input at every edge (a FIFO
       entry and the skid entry take ``in_data_i``); pointers, counts and valid flags (reset
       control state) are unchanged
     - only the entry written by a push loads
   * - ``axl_rst_sync``
     - ``rst_no = rst_ni`` at once (combinational), in both directions
     - ``rst_no`` falls with ``rst_ni`` and rises on the second rising edge of ``clk_i`` after
       ``rst_ni`` rises
   * - top level, core domain
     - every unit's reset is ``rst_ni`` itself
     - every unit's reset is ``rst_ni`` synchronized to ``clk_i``
   * - register block, APB domain
     - the APB side's reset is ``presetn_i`` itself
     - ``presetn_i`` synchronized to ``pclk_i``

``axl_sync`` (the crossings' two-flop synchronizers), ``axl_ram_2p_be`` (per-byte enable
flops, no gate) and the macro forms of the RAM wrappers (``AXL_ASAP7``, arrays on the SRAM
macros) are not changed by test mode (their row-select registers are enable flops). The
SRAM macros have no built-in self-test and no scan bypass; the scan chains see their pins as
unobserved inputs and uncontrolled outputs.

Test mode is for scan test only: with ``test_mode_i = 1`` the storage behind clock gates is
overwritten at every edge, so the cache does not hold data and its responses are meaningless.
After a test, ``test_mode_i`` returns to 0 while both resets are asserted, and the block is
reset as at power-up before functional use. The gates' test enable is driven by the static
test mode, not by a scan enable: during capture the gates stay on, so the functional enable
logic of the gates (the ``en_i`` nets) is observed only where it also feeds a flop
(``doc/known_issues.rst``).

``test_mode_i`` is a port of every module that holds a clock gate or a reset synchronizer,
directly or below it, with the one name ``test_mode_i`` and connected by name, from the top
level down (no hierarchical reference, no global signal); only the clock-gate cell's own pin
is named ``test_en_i``. The testbenches tie it to 0.

Software sequences
------------------

The register map, the field rules and the software sequences are defined in the register
document (sections "Register map", "Field notes" and "Software sequences"); ``sw/axl_l2c.c``
with ``sw/axl_l2c.h`` implements the sequences and ``sw/axl_l2c_err_example.c`` is an error
interrupt handler built on them. This section says what each sequence is for and what an
integrator has to provide; the register document's steps, field names and bit positions are
the reference.

Initialization
  After both resets: check ``ID`` and ``VERSION`` (major version 1: register map version 1.0),
  read the geometry from ``CONFIG0`` and ``CONFIG1``, program the hash, the partition masks, the
  scrub interval and the prefetch and write-back attributes while the cache is still empty,
  clear the status registers and enable the interrupts the system handles (register document,
  "Initialization").
  ``HASH_MASKn`` may change only while the cache holds no valid line.

Scratchpad split
  The split is drained by hardware. Software stops using the scratchpad window, removes the
  ways ``W`` from every ``PART_WAYSn`` and polls ``MNT_STATUS.DRAIN_BUSY`` = 0, then, once
  ``MNT_STATUS.QUEUE_FULL`` reads 0, writes ``SPM_WAYS`` with ``W`` added. The register block
  queues a clean and invalidate of the ways of ``W`` (maintenance scope "way mask"); the ways
  stay cache ways, and the new scratchpad slots answer DECERR, until that command completes.
  ``IRQ_STATUS.DRAIN_DONE`` (``irq_maint_o`` when enabled) or ``DRAIN_BUSY`` = 0 marks the end;
  ``MNT_RESULT`` tells whether every write-back of the drain succeeded. Returning ways is the
  reverse: stop using the window, write ``SPM_WAYS`` without them, wait for ``DRAIN_DONE``, then
  add them to the partition masks; their scratchpad content is lost (register document,
  "Scratchpad split"). A write of ``SPM_WAYS`` fails with ``PSLVERR`` while a drain runs or the
  command queue is full, and the scratchpad mask never shares a way with a partition mask.

Maintenance
  Write the operands of the scope (address range, set and way, partition, or ``MNT_WAYS`` for
  the way-mask scope), poll ``MNT_STATUS.QUEUE_FULL`` = 0 and write ``MNT_CMD`` with ``GO`` = 1.
  Commands complete in issue order; ``MNT_STATUS.DONE_COUNT`` advances at each completion and
  ``BUSY`` = 0 means all are done. The barrier scope (``SYNC``) completes when every write-back
  that any bank accepted before it has been acknowledged by memory: software issues it after
  its cleans, for example before another agent reads the memory. ``MNT_RESULT.ERR`` and
  ``ERR_INDEX`` name the first command that completed with an error response since the last
  clear (register document, "Maintenance command and interrupt").

Errors and injection
  On ``irq_err_o``, software clears the error bits of ``IRQ_STATUS`` that are set first, then
  drains the record queue (``ERR_STATUS`` while ``V`` = 1: read ``ERR_ADDR_LO/HI`` and
  ``ERR_MISC``, release the record), then checks ``ERR_LOST`` and the per-bank corrected-error
  counters; in this order no interrupt is lost (register document, "Error handling"). Error
  injection arms one flip of codeword bits in a named bank, made at its next array write that a
  later read or scrub finds (or at the next such write of a given set and way; the register
  document says which writes) and reported by ``INJ_STATUS.DONE``; the flipped bits
  are found by the next read or scrub step and reported as an error record like any other
  (register document, "Error injection"). Injection changes stored data and is meant for
  bring-up and diagnostics.

Performance monitor
  Eight 48-bit counters, each counting one event selected by ``PMUn_EVTSEL`` (with source and
  partition masks for the request events). Software stops the counters, programs the event
  selections, clears and starts them through ``PMU_CTRL``, runs the workload, stops them, and
  reads ``PMUn_CNT_LO`` before ``PMUn_CNT_HI`` and then ``PMU_OVF`` (register document,
  "Performance monitor", which also lists the events).

Error handling
--------------

``sw/axl_l2c_err_example.c`` is the reference handler of ``irq_err_o``: it clears the error
bits of ``IRQ_STATUS`` first, then reads and releases every record of the queue, then reads and
clears ``ERR_LOST``. It handles each uncorrected kind as the register document's "Error
handling" says: the line addresses of poisoned words (kinds 3 and 6, once per line) are kept
for the system software, which must stop using those lines or replace them by a full-line write
or invalidate them; a line written back with poisoned words (kind 4) or a write-back answered
with an error (kind 5) goes to a memory-error hook; a lost tag (kind 7) goes to a hook with its
bank, set and way, whose line may have been dirty and now reads memory's data. It also reports
banks whose corrected-error count reached the threshold. A poisoned word answers SLVERR on the
beats that overlap it until the line is invalidated or replaced by a full-line write.


Poison on the manager ports
---------------------------

The cache keeps poison per 64-bit word (architecture specification, "Poison and error
containment"). A dirty line with poisoned words is written back with ``m_axi_wuser_o`` bit ``j``
set on each W beat whose 64-bit word ``j`` is poisoned, and a refill takes ``m_axi_ruser_i`` bit
``j`` of each R beat as the poison of that word, as AMBA 5 poison signalling does. The cache
carries poison on these signals and never creates it there (memory-side manager document,
"Errors").

- A memory or interconnect that stores poison (for example by writing a poisoned word with a
  check-bit pattern of its own ECC that it later returns as poisoned) connects both signals; a
  poisoned word then stays poisoned across an eviction and a later refill.
- A memory that does not store poison ties ``m_axi_ruser_i`` low and leaves ``m_axi_wuser_o``
  unconnected. The indication is then lost at the write-back: a later refill returns the
  written bits as good data, and only the error record of the original uncorrectable error
  (``irq_err_o``, ``ERR_STATUS``) tells software that the line is corrupt. Software that must
  contain such data acts on the record before the line can be evicted, or treats the record as
  fatal.
- An uncorrectable error that the memory detects itself is answered with RRESP SLVERR; the
  reads waiting for that refill are then answered SLVERR, independent of the poison signals.

Verification summary
--------------------

What was run on this version, by target (figures in ``doc/test_plan.rst``,
``doc/coverage.rst`` and ``doc/known_issues.rst``):

- ``make test``: parameter checks (``dv/tests/cases/cfg_checks.list``), unit tests and the
  top-level tests of each configuration against the reference model (``dv/model``) and the
  scoreboard, with AXI and APB protocol checkers on every port.
- The driver and the error-handling example of ``sw/`` run as shipped inside the top-level
  testbench through a DPI-C bridge (test ``sw_driver``, ``dv/sw/axl_sw_bridge.cpp``): bring-up,
  partition and scratchpad moves, each maintenance scope, injected uncorrectable errors handled
  by the example's interrupt handler (a poisoned word read, a tag lost, a dirty line written back
  poisoned and its poisoned refill: each reported through the example's hooks, which the bridge
  logs), the performance counters. Every register access the
  driver makes must be one 32-bit access at a word-aligned offset and complete without PSLVERR. Which
  configurations it has run on is in ``doc/known_issues.rst``, "Verification gaps"; the test
  ``port_user`` checks the per-port defaults.
- ``make lint`` compiles ``sw/`` for RV32 and Cortex-M0 with clang-14 and fails on any register
  access that is not one aligned 32-bit load or store (``lint/sw_access.sh``), checks this
  guide's signal table against the top level, and regenerates the register files from the
  SystemRDL source.
- ``make macros`` gives the macro list above.
