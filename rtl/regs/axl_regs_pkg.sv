// Axial-L2C register block private definitions: widths and constants of the register block, the
// two records that cross between the APB and core clock domains, and the access record that the
// register file hands to its function modules. The register offsets and field positions are in
// axl_regs_map_pkg, generated from rtl/regs/axl_l2c_regs.rdl; doc/registers.rst is the map.
package axl_regs_pkg;

  localparam int unsigned RegW = 32;  // register and APB data width
  localparam int unsigned StrbW = RegW / 8;  // APB byte strobes
  localparam int unsigned WordW = axl_pkg::ApbAddrW - 2;  // word index within the window

  localparam logic [RegW-1:0] IdValue = 32'h4158_4C32;  // ASCII "AXL2"
  localparam logic [15:0] VersionMajor = 16'd1;
  localparam logic [15:0] VersionMinor = 16'd0;

  // Reset values of configuration-independent fields.
  localparam logic [15:0] ScrubIntervalReset = 16'd1024;
  localparam logic [31:0] HashMask0Reset = 32'h5555_5555;
  localparam logic [31:0] HashMask1Reset = 32'hAAAA_AAAA;
  localparam logic [3:0] PortWeightReset = 4'd1;
  localparam int unsigned PortWeightW = 4;  // PORT_WEIGHT: 4 bits per port

  // Address high registers: address bits [39:32] in [7:0].
  localparam int unsigned AddrHiW = axl_pkg::AddrW - 32;
  localparam int unsigned SetW = 16;  // set fields of MNT_SETWAY and INJ_SETWAY
  localparam int unsigned DoneCountW = 16;  // MNT_STATUS.DONE_COUNT

  // Error record queue and counters.
  localparam int unsigned ErrQueueDepth = 4;  // records held
  localparam int unsigned ErrCntW = 16;  // ERR_LOST, ERR_CE_COUNTk, ERR_CE_THRESH

  // Performance monitor.
  localparam int unsigned PmuCntW = 48;  // event counter width
  localparam int unsigned PmuEvtW = 5;  // PMUn_EVTSEL.EVENT
  localparam int unsigned PmuSrcW = 6;  // PMUn_EVTSEL.SRC_MASK: ports, prefetcher, maintenance
  localparam int unsigned OccW = 16;  // PMU_OCCn

  // Performance events (PMUn_EVTSEL.EVENT).
  typedef enum logic [PmuEvtW-1:0] {
    PMU_EV_NONE       = 5'd0,
    PMU_EV_CYCLES     = 5'd1,
    PMU_EV_RD_HIT     = 5'd2,
    PMU_EV_RD_MISS    = 5'd3,
    PMU_EV_WR_HIT     = 5'd4,
    PMU_EV_WR_MISS    = 5'd5,
    PMU_EV_AMO        = 5'd6,
    PMU_EV_PARK       = 5'd7,
    PMU_EV_REPLAY     = 5'd8,
    PMU_EV_EVICT      = 5'd9,
    PMU_EV_WB         = 5'd10,
    PMU_EV_MSHR_FULL  = 5'd11,
    PMU_EV_PF_USEFUL  = 5'd12,
    PMU_EV_PF_LATE    = 5'd13,
    PMU_EV_ECC_CORR   = 5'd14,
    PMU_EV_ECC_UNCORR = 5'd15,
    PMU_EV_PF_ISSUED  = 5'd16
  } axl_pmu_ev_e;

  // IRQ_STATUS / IRQ_ENABLE bit positions.
  localparam int unsigned IrqW = 8;
  localparam int unsigned IrqErrCorrBit = 0;  // irq_err_o
  localparam int unsigned IrqErrUncorrBit = 1;  // irq_err_o
  localparam int unsigned IrqMntDoneBit = 2;  // irq_maint_o
  localparam int unsigned IrqDrainDoneBit = 3;  // irq_maint_o
  localparam int unsigned IrqCeThreshBit = 4;  // irq_err_o
  localparam int unsigned IrqErrOvfBit = 5;  // irq_err_o
  localparam int unsigned IrqMntErrBit = 6;  // irq_maint_o
  localparam int unsigned IrqInjDoneBit = 7;  // irq_err_o
  localparam logic [IrqW-1:0] IrqErrMask = 8'b1011_0011;  // bits that drive irq_err_o
  localparam logic [IrqW-1:0] IrqMaintMask = 8'b0100_1100;  // bits that drive irq_maint_o

  // State of the APB side. After a reset of presetn_i it waits out the crossing's synchronizers
  // (GUARD), sends one read of ID with tag 1 (SYNC) and drops responses until one with tag 1 has
  // come back (DRAIN); then it serves APB (RUN).
  typedef enum logic [1:0] {
    APB_GUARD = 2'd0,
    APB_SYNC  = 2'd1,
    APB_DRAIN = 2'd2,
    APB_RUN   = 2'd3
  } axl_regs_apb_state_e;

  // Register access carried from the APB domain to the core domain.
  typedef struct packed {
    logic                         write;  // PWRITE
    logic [axl_pkg::ApbAddrW-1:0] addr;   // PADDR, byte address in the window
    logic [RegW-1:0]              wdata;  // PWDATA
    logic [StrbW-1:0]             strb;   // PSTRB
    logic                         tag;    // access tag, returned in the response
  } axl_regs_req_t;

  // Access response carried back to the APB domain.
  typedef struct packed {
    logic            slverr;  // PSLVERR
    logic [RegW-1:0] rdata;   // PRDATA (zero for writes and errors)
    logic            tag;     // tag of the access answered
  } axl_regs_rsp_t;

  // Access as the function modules of the register file see it, in the cycle it executes; the
  // write enable and the read strobe come separately, after the PSLVERR checks.
  typedef struct packed {
    logic [WordW-1:0] word;   // word index
    logic [RegW-1:0]  wdata;  // PWDATA
    logic [RegW-1:0]  bmask;  // PSTRB expanded to bits
  } axl_regs_acc_t;

  // Answer of a function module to the access: computed from the access and the module's state,
  // never from the final PSLVERR, so that the write enable (fire, write, no PSLVERR) is no loop.
  typedef struct packed {
    logic            sel;    // the word is a register of this module
    logic            ro;     // that register has no writable field
    logic            err;    // the write is refused (reserved value or state)
    logic [RegW-1:0] rdata;  // read value of that register
  } axl_regs_ans_t;

  // New value of a register: the read value with the written bytes replaced.
  function automatic logic [RegW-1:0] merge(logic [RegW-1:0] rd, logic [RegW-1:0] wdata,
                                            logic [RegW-1:0] bmask);
    return (rd & ~bmask) | (wdata & bmask);
  endfunction


endpackage
