// Axial-L2C register map (SystemRDL 2.0). This file is the one description of the register
// map: the C header sw/axl_l2c_regs.h, the IP-XACT export rtl/regs/axl_l2c_regs.xml, the
// register tables doc/registers_map.inc and the offset package rtl/regs/axl_regs_map_pkg.sv are
// generated from it by rtl/regs/regs.mk (make regs-gen; make lint checks them). The access
// rules, the conditions that answer PSLVERR and the software sequences are in
// doc/registers.rst; the register block RTL (rtl/regs/) is written by hand against both.
//
// Reset values that depend on the configuration are given here for the Gateway configuration;
// the user property axl_reset names the rule that the hardware follows in every configuration.

property axl_reset {
  type = string;
  component = field;
};

addrmap axl_l2c_regs {
  name = "Axial-L2C register block";
  desc = "APB4 register window of 4 KiB; 32-bit registers at word-aligned offsets.";
  default regwidth = 32;
  default accesswidth = 32;
  default sw = rw;
  default hw = r;

  // ---------------------------------------------------------------------------------------------
  // Identification and configuration
  // ---------------------------------------------------------------------------------------------
  reg {
    name = "Identification";
    field {
      sw = r; hw = na;
      desc = "ASCII \"AXL2\".";
    } VALUE[31:0] = 0x41584C32;
  } ID @ 0x000;

  reg {
    name = "Register map version";
    field { sw = r; hw = na; desc = "Register map minor version."; } MINOR[15:0] = 0;
    field { sw = r; hw = na; desc = "Register map major version."; } MAJOR[31:16] = 1;
  } VERSION @ 0x004;

  reg {
    name = "Configuration 0";
    default sw = r;
    default hw = w;
    field { desc = "Subordinate ports, 1 to 4."; axl_reset = "NumPorts"; } NUM_PORTS[3:0] = 4;
    field { desc = "Banks, 1, 2 or 4."; axl_reset = "NumBanks"; } NUM_BANKS[7:4] = 4;
    field { desc = "Ways per set, 4, 8 or 16."; axl_reset = "NumWays"; } NUM_WAYS[12:8] = 16;
    field { desc = "Partitions, 1 to 8."; axl_reset = "NumParts"; } NUM_PARTS[19:16] = 8;
    field {
      desc = "log2 of the sets per bank."; axl_reset = "log2(sets per bank)";
    } SETS_LOG2[23:20] = 8;
    field {
      desc = "log2 of the capacity in KiB (4 = 16 KiB ... 10 = 1 MiB).";
      axl_reset = "log2(CacheBytes / 1024)";
    } CACHE_KIB_LOG2[27:24] = 10;
  } CONFIG0 @ 0x008;

  reg {
    name = "Configuration 1";
    default sw = r;
    default hw = w;
    field { desc = "MSHR entries per bank."; axl_reset = "NumMshr"; } NUM_MSHR[4:0] = 16;
    field { desc = "Write-back buffer entries per bank."; axl_reset = "NumWb"; } NUM_WB[11:8] = 8;
    field { desc = "Prefetch streams."; axl_reset = "NumStreams"; } NUM_STREAMS[16:12] = 16;
    field { desc = "Prefetch line budget."; axl_reset = "PfBudget"; } PF_BUDGET[23:17] = 64;
    field { desc = "Manager ports, 1 or 2."; axl_reset = "NumMemPorts"; } NUM_MEM_PORTS[25:24] = 2;
    field {
      desc = "Subordinate data width: 0 = 64 bits, 1 = 128 bits."; axl_reset = "PortDataW";
    } PORT_WIDTH[27:26] = 1;
    field {
      desc = "Manager data width: 0 = 64 bits, 1 = 128 bits."; axl_reset = "MemDataW";
    } MEM_WIDTH[29:28] = 1;
  } CONFIG1 @ 0x00C;

  // ---------------------------------------------------------------------------------------------
  // Unit controls
  // ---------------------------------------------------------------------------------------------
  reg {
    name = "Control";
    field { desc = "Stream prefetcher on (csr_o.pf_enable)."; } PF_ENABLE[0:0] = 1;
    field { desc = "Patrol scrubber on (csr_o.scrub_enable)."; } SCRUB_ENABLE[1:1] = 0;
  } CTRL @ 0x010;

  reg {
    name = "Scrub interval";
    field {
      desc = "clk_i cycles between patrol scrub steps; 0 is reserved (PSLVERR).";
    } INTERVAL[15:0] = 1024;
  } SCRUB_INTERVAL @ 0x014;

  reg {
    name = "Bank hash mask 0";
    field {
      desc = "Mask of bank-select bit 0 (architecture, \"Bank hash\"); zero with one bank.";
      axl_reset = "0x5555_5555; 0 with one bank";
    } MASK[31:0] = 0x55555555;
  } HASH_MASK0 @ 0x018;

  reg {
    name = "Bank hash mask 1";
    field {
      desc = "Mask of bank-select bit 1; zero with fewer than four banks.";
      axl_reset = "0xAAAA_AAAA; 0 with fewer than four banks";
    } MASK[31:0] = 0xAAAAAAAA;
  } HASH_MASK1 @ 0x01C;

  reg {
    name = "Crossbar port weights";
    field {
      desc = "Credits of port 0 per arbitration round (0 counts as 1).";
    } W0[3:0] = 1;
    field {
      desc = "Credits of port 1; zero when absent."; axl_reset = "1; 0 when absent";
    } W1[7:4] = 1;
    field {
      desc = "Credits of port 2; zero when absent."; axl_reset = "1; 0 when absent";
    } W2[11:8] = 1;
    field {
      desc = "Credits of port 3; zero when absent."; axl_reset = "1; 0 when absent";
    } W3[15:12] = 1;
  } PORT_WEIGHT @ 0x020;

  reg {
    name = "Scratchpad ways";
    field {
      desc = "Ways given to the scratchpad. A write that adds ways starts the hardware drain
              (MNT_STATUS.SPM_DRAIN); bits at or above NumWays read 0.";
    } WAYS[15:0] = 0;
  } SPM_WAYS @ 0x024;

  reg {
    name = "Scratchpad base, low";
    field {
      desc = "Scratchpad window base, address bits [31:0]; bits below log2(CacheBytes) read 0.";
      axl_reset = "2^40 - CacheBytes, bits [31:0]";
    } BASE[31:0] = 0xFFF00000;
  } SPM_BASE_LO @ 0x028;

  reg {
    name = "Scratchpad base, high";
    field { desc = "Scratchpad window base, address bits [39:32]."; } BASE[7:0] = 0xFF;
  } SPM_BASE_HI @ 0x02C;

  reg {
    name = "Prefetch control";
    field {
      desc = "Partitions whose accesses train the prefetcher and are prefetched for
              (csr_o.pf_part_enable); bits at or above NumParts read 0.";
      axl_reset = "NumParts low bits set";
    } PART_ENABLE[7:0] = 0xFF;
    field {
      desc = "Streams in use (csr_o.pf_streams), 1 to NumStreams; other values PSLVERR.";
      axl_reset = "NumStreams";
    } STREAMS[12:8] = 16;
    field {
      desc = "MSHRs per bank that a prefetch leaves free (csr_o.pf_mshr_reserve), below
              NumMshr; other values PSLVERR.";
      axl_reset = "NumMshr / 16, at least 1";
    } MSHR_RESERVE[20:16] = 1;
  } PF_CTRL @ 0x030;

  reg {
    name = "Prefetch depth and budget";
    field {
      desc = "Largest stream depth in lines (csr_o.pf_max_depth), 1 to PfBudget; other values
              PSLVERR.";
      axl_reset = "PfBudget";
    } MAX_DEPTH[6:0] = 64;
    field {
      desc = "Prefetch line budget in use (csr_o.pf_budget), 1 to PfBudget; other values
              PSLVERR.";
      axl_reset = "PfBudget";
    } BUDGET[14:8] = 64;
  } PF_DEPTH @ 0x034;

  reg {
    name = "Write-back attributes";
    field { desc = "AWQOS of write-backs (csr_o.wb_qos)."; } QOS[3:0] = 0;
    field { desc = "AWPROT of write-backs (csr_o.wb_prot)."; } PROT[6:4] = 0;
  } WB_ATTR @ 0x038;

  reg part_ways_r {
    name = "Partition way mask";
    field {
      desc = "Ways the partition may allocate into; zero for partitions at or above NumParts.";
      axl_reset = "NumWays low bits set; 0 for n >= NumParts";
    } WAYS[15:0] = 0xFFFF;
  };
  part_ways_r PART_WAYS[8] @ 0x040 += 0x4;

  reg port_user_r {
    name = "Port default partition and prefetch hint";
    field {
      desc = "Partition ID of the port's requests when EN is set (AxUSER[2:0] encoding).";
      axl_reset = "0; the register reads 0 for ports at or above NumPorts";
    } PART[2:0] = 0;
    field {
      desc = "Prefetch hint of the port's requests when EN is set (AxUSER[4:3] encoding).";
    } HINT[4:3] = 0;
    field {
      desc = "1: PART and HINT replace the port's AxUSER on every AR and AW; 0: AxUSER is used.";
    } EN[31:31] = 0;
  };
  port_user_r PORT_USER[4] @ 0x060 += 0x4;

  // ---------------------------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------------------------
  reg {
    name = "Maintenance command";
    field {
      desc = "0 clean, 1 invalidate, 2 clean and invalidate, 3 reserved (PSLVERR).";
    } OP[1:0] = 0;
    field {
      desc = "0 address range, 1 set and way, 2 partition, 3 whole cache, 4 way mask (MNT_WAYS),
              5 barrier (SYNC); 6 and 7 reserved (PSLVERR).";
    } SCOPE[4:2] = 0;
    field {
      sw = w; hw = r;
      desc = "Write 1: issue the command built from OP and SCOPE as written in this access and
              the current operand registers.";
    } GO[31:31] = 0;
  } MNT_CMD @ 0x080;

  reg {
    name = "Maintenance range start, low";
    field { desc = "Range start, address bits [31:6] (line granular)."; } ADDR[31:6] = 0;
  } MNT_ADDR_LO @ 0x084;

  reg {
    name = "Maintenance range start, high";
    field { desc = "Range start, address bits [39:32]."; } ADDR[7:0] = 0;
  } MNT_ADDR_HI @ 0x088;

  reg {
    name = "Maintenance range end, low";
    field {
      desc = "Range end (inclusive: the line holding it is included), address bits [31:6].";
    } ADDR[31:6] = 0;
  } MNT_ADDR_END_LO @ 0x08C;

  reg {
    name = "Maintenance range end, high";
    field { desc = "Range end, address bits [39:32]."; } ADDR[7:0] = 0;
  } MNT_ADDR_END_HI @ 0x090;

  reg {
    name = "Maintenance set and way";
    field { desc = "Way of a set/way command."; } WAY[3:0] = 0;
    field { desc = "Bank of a set/way command."; } BANK[5:4] = 0;
    field { desc = "Set of a set/way command."; } SET[23:8] = 0;
  } MNT_SETWAY @ 0x094;

  reg {
    name = "Maintenance partition";
    field { desc = "Partition of a partition command."; } PART[2:0] = 0;
  } MNT_PART @ 0x098;

  reg {
    name = "Maintenance status";
    default sw = r;
    default hw = w;
    field {
      desc = "A command waits in the register block (engine queue full); a GO or a scratchpad
              split change now fails.";
    } QUEUE_FULL[0:0] = 0;
    field { desc = "A command is held, queued or running."; } BUSY[1:1] = 0;
    field {
      desc = "A partition mask changed and not every bank has been idle since, or SPM_DRAIN.";
    } DRAIN_BUSY[2:2] = 0;
    field {
      desc = "A scratchpad split change is in progress: its clean and invalidate by way mask is
              held, queued or running, or the new split is settling.";
    } SPM_DRAIN[3:3] = 0;
    field { desc = "Completed commands, wraps at 2^16."; } DONE_COUNT[31:16] = 0;
  } MNT_STATUS @ 0x09C;

  reg {
    name = "Maintenance way mask";
    field {
      desc = "Ways of a way-mask command; bits at or above NumWays read 0.";
    } WAYS[15:0] = 0;
  } MNT_WAYS @ 0x0A0;

  reg {
    name = "Maintenance completion status";
    field {
      sw = r; hw = w;
      desc = "Response of the most recently completed command: 0 OKAY, 2 SLVERR, 3 DECERR.";
    } RESP[1:0] = 0;
    field {
      sw = r; hw = w;
      desc = "The most recently completed command was a scratchpad drain issued by hardware.";
    } HW[2:2] = 0;
    field {
      sw = rw; hw = w; onwrite = woclr;
      desc = "A command completed with an error since this bit was cleared.";
    } ERR[8:8] = 0;
    field {
      sw = r; hw = w;
      desc = "Response of the first command that completed with an error while ERR was clear.";
    } ERR_RESP[10:9] = 0;
    field {
      sw = r; hw = w;
      desc = "DONE_COUNT just after that command completed (its completion number).";
    } ERR_INDEX[31:16] = 0;
  } MNT_RESULT @ 0x0A4;

  // ---------------------------------------------------------------------------------------------
  // Error records (queue head) and corrected-error counters
  // ---------------------------------------------------------------------------------------------
  reg {
    name = "Error record status (queue head)";
    field {
      sw = rw; hw = w; onwrite = woclr;
      desc = "The queue holds a record; this register and ERR_ADDR_*, ERR_MISC show the oldest.
              Write 1 to release it.";
    } V[0:0] = 0;
    field {
      sw = r; hw = w;
      desc = "Records were lost after this one: the bank lost records before it, or records
              arrived while the queue was full and this was the newest record.";
    } OF[1:1] = 0;
    field { sw = r; hw = w; desc = "Uncorrected error (any kind but 0 and 2)."; } UE[2:2] = 0;
    field { sw = r; hw = w; desc = "Corrected error (kinds 0 and 2)."; } CE[3:3] = 0;
    field {
      sw = r; hw = w;
      desc = "axl_err_kind_e: 0 tag corrected, 1 tag uncorrectable (not produced: every
              uncorrectable tag is reported as 7), 2 data corrected, 3 data uncorrectable,
              4 uncorrectable dirty victim, 5 write-back error, 6 refill with poisoned words,
              7 tag lost.";
    } KIND[6:4] = 0;
    field {
      sw = r; hw = w;
      desc = "axl_err_src_e: 0 access, 1 patrol scrub, 2 refill, 3 eviction or clean (write-back),
              4 memory response.";
    } SRC[10:8] = 0;
    field {
      sw = r; hw = w;
      desc = "Records held in the queue, head included (0 to 4).";
    } COUNT[14:12] = 0;
  } ERR_STATUS @ 0x0C0;

  reg {
    name = "Error record address, low";
    field {
      sw = r; hw = w;
      desc = "Line address of the head record, address bits [31:6].";
    } ADDR[31:6] = 0;
  } ERR_ADDR_LO @ 0x0C4;

  reg {
    name = "Error record address, high";
    field {
      sw = r; hw = w;
      desc = "Line address of the head record, address bits [39:32].";
    } ADDR[7:0] = 0;
  } ERR_ADDR_HI @ 0x0C8;

  reg {
    name = "Error record syndrome and location";
    default sw = r;
    default hw = w;
    field { desc = "SECDED syndrome."; } SYNDROME[7:0] = 0;
    field { desc = "64-bit word of the line (data errors)."; } WORD[10:8] = 0;
    field { desc = "Way of the line."; } WAY[15:12] = 0;
    field { desc = "Reporting bank."; } BANK[17:16] = 0;
  } ERR_MISC @ 0x0CC;

  reg {
    name = "Lost error records";
    field {
      sw = rw; hw = w; onwrite = wclr;
      desc = "Records that arrived while the queue was full, saturating; any write clears.";
    } COUNT[15:0] = 0;
  } ERR_LOST @ 0x0D0;

  reg {
    name = "Corrected-error threshold";
    field {
      desc = "IRQ_STATUS.CE_THRESH is raised when a bank's corrected-error count reaches this
              value; 0 disables the threshold.";
    } THRESH[15:0] = 0;
  } ERR_CE_THRESH @ 0x0D4;

  reg err_ce_count_r {
    name = "Corrected errors of a bank";
    field {
      sw = rw; hw = w; onwrite = wclr;
      desc = "Corrected-error records of the bank, saturating; any write clears. Zero for banks
              at or above NumBanks.";
    } COUNT[15:0] = 0;
  };
  err_ce_count_r ERR_CE_COUNT[4] @ 0x0E0 += 0x4;

  // ---------------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------------
  // Every IRQ_STATUS bit is set by its event and cleared by writing 1; IRQ_ENABLE has the same
  // positions.
  reg {
    name = "Interrupt status";
    default sw = rw;
    default hw = w;
    default onwrite = woclr;
    field { desc = "A corrected error record arrived (irq_err_o)."; } ERR_CORR[0:0] = 0;
    field { desc = "An uncorrected error record arrived (irq_err_o)."; } ERR_UNCORR[1:1] = 0;
    field { desc = "A maintenance command completed (irq_maint_o)."; } MNT_DONE[2:2] = 0;
    field {
      desc = "A partition drain or a scratchpad drain finished (irq_maint_o).";
    } DRAIN_DONE[3:3] = 0;
    field {
      desc = "A bank's corrected-error count reached ERR_CE_THRESH (irq_err_o).";
    } CE_THRESH[4:4] = 0;
    field { desc = "An error record was lost, queue full (irq_err_o)."; } ERR_OVF[5:5] = 0;
    field {
      desc = "A maintenance command completed with an error (irq_maint_o).";
    } MNT_ERR[6:6] = 0;
    field { desc = "An armed error injection was performed (irq_err_o)."; } INJ_DONE[7:7] = 0;
  } IRQ_STATUS @ 0x100;

  reg {
    name = "Interrupt enable (same positions as IRQ_STATUS)";
    field { desc = "A corrected error record arrived (irq_err_o)."; } ERR_CORR[0:0] = 0;
    field { desc = "An uncorrected error record arrived (irq_err_o)."; } ERR_UNCORR[1:1] = 0;
    field { desc = "A maintenance command completed (irq_maint_o)."; } MNT_DONE[2:2] = 0;
    field {
      desc = "A partition drain or a scratchpad drain finished (irq_maint_o).";
    } DRAIN_DONE[3:3] = 0;
    field {
      desc = "A bank's corrected-error count reached ERR_CE_THRESH (irq_err_o).";
    } CE_THRESH[4:4] = 0;
    field { desc = "An error record was lost, queue full (irq_err_o)."; } ERR_OVF[5:5] = 0;
    field {
      desc = "A maintenance command completed with an error (irq_maint_o).";
    } MNT_ERR[6:6] = 0;
    field { desc = "An armed error injection was performed (irq_err_o)."; } INJ_DONE[7:7] = 0;
  } IRQ_ENABLE @ 0x104;

  // ---------------------------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------------------------
  reg {
    name = "Error injection arm";
    field { desc = "1: tag array, 0: data array."; } TAG[0:0] = 0;
    field {
      desc = "1: flip codeword bits BITPOS and BITPOS + 1 (uncorrectable); 0: flip BITPOS.";
    } DBL[1:1] = 0;
    field {
      desc = "1: only on a write of (INJ_SETWAY.SET, INJ_SETWAY.WAY); 0: on the next write.";
    } AT_SETWAY[2:2] = 0;
    field { desc = "Bank to arm; below NumBanks (PSLVERR otherwise)."; } BANK[5:4] = 0;
    field { desc = "Data array: 64-bit word whose codeword is changed."; } WORD[10:8] = 0;
    field {
      desc = "First codeword bit flipped: below 72 for data, 71 with DBL (PSLVERR otherwise).";
    } BITPOS[22:16] = 0;
    field {
      sw = w; hw = r;
      desc = "Write 1: arm the injection with the fields as written in this access (one inj_o
              strobe); fails while INJ_STATUS.PENDING.";
    } ARM[31:31] = 0;
  } INJ_CTRL @ 0x140;

  reg {
    name = "Error injection set and way";
    field { desc = "Way of an AT_SETWAY injection."; } WAY[3:0] = 0;
    field { desc = "Set of an AT_SETWAY injection."; } SET[23:8] = 0;
  } INJ_SETWAY @ 0x144;

  reg {
    name = "Error injection status";
    field {
      sw = r; hw = w;
      desc = "An injection is armed and its bank has not answered inj_done yet.";
    } PENDING[0:0] = 0;
    field {
      sw = rw; hw = w; onwrite = woclr;
      desc = "An armed injection was performed (the bank's inj_done); write 1 to clear.";
    } DONE[1:1] = 0;
  } INJ_STATUS @ 0x148;

  // ---------------------------------------------------------------------------------------------
  // Performance monitor
  // ---------------------------------------------------------------------------------------------
  reg {
    name = "Performance monitor control";
    field { desc = "Counters count while set."; } ENABLE[0:0] = 0;
    field {
      sw = w; hw = r;
      desc = "Write 1: clear every event counter and PMU_OVF.";
    } RESET[1:1] = 0;
  } PMU_CTRL @ 0x200;

  reg {
    name = "Performance counter overflow";
    field {
      sw = rw; hw = w; onwrite = woclr;
      desc = "Counter n wrapped from 2^48 - 1 to 0; write 1 to clear.";
    } OVF[7:0] = 0;
  } PMU_OVF @ 0x204;

  regfile pmu_counter_rf {
    reg {
      name = "Event select";
      field {
        desc = "Event: 0 none, 1 cycles, 2 read hit, 3 read miss, 4 write hit, 5 write miss,
                6 atomic, 7 parked, 8 replay, 9 eviction, 10 write-back, 11 MSHRs full,
                12 useful prefetch, 13 late prefetch, 14 corrected ECC error, 15 uncorrected ECC
                error, 16 prefetch issued; 17 to 31 count nothing.";
      } EVENT[4:0] = 0;
      field {
        desc = "Requester filter of events 2 to 7, 12 and 13: bit s counts requester s (ports 0
                to 3, 4 prefetcher, 5 maintenance).";
      } SRC_MASK[13:8] = 0x3F;
      field {
        desc = "Partition filter of events 2 to 7, 12 and 13: bit p counts partition p.";
      } PART_MASK[23:16] = 0xFF;
    } EVTSEL @ 0x0;
    reg {
      name = "Counter, low";
      field {
        sw = r; hw = w;
        desc = "Counter bits [31:0]; a read latches bits [47:32] for PMUn_CNT_HI.";
      } COUNT[31:0] = 0;
    } CNT_LO @ 0x4;
    reg {
      name = "Counter, high";
      field {
        sw = r; hw = w;
        desc = "Counter bits [47:32] as latched by the last read of a PMUn_CNT_LO.";
      } COUNT[15:0] = 0;
    } CNT_HI @ 0x8;
  };
  pmu_counter_rf PMU[8] @ 0x280 += 0x10;

  reg pmu_occ_r {
    name = "Partition occupancy";
    field {
      sw = r; hw = w;
      desc = "Resident lines allocated by the partition, all banks; zero for partitions at or
              above NumParts.";
    } LINES[15:0] = 0;
  };
  pmu_occ_r PMU_OCC[8] @ 0x300 += 0x4;
};
