// Private definitions of the maintenance engine axl_maint: request credits, command contexts,
// walker states, the queued command record and the issued request record.
package axl_maint_pkg;

  // Requests outstanding at once to one bank. Sixteen cover the round trip of about ten cycles
  // through the crossbar and a bank plus a bank's share of the manager ports' write-back rate
  // over a write round trip (doc/maint.rst, "Credit figure").
  localparam int unsigned MntBankCredits = 16;
  localparam int unsigned MntSlotW = 4;  // credit slot index within a bank, low bits of the tag

  // Commands tracked at once: the one being walked and those whose walk is done but whose
  // responses are still outstanding. They complete in order.
  localparam int unsigned MntCtxs = 4;
  localparam int unsigned MntCtxW = 2;  // context index

  // Count of requests outstanding per context, 0 to MntBankCredits * MaxBanks.
  localparam int unsigned MntCntW = $clog2(MntBankCredits * axl_pkg::MaxBanks + 1);

  // Walker state.
  typedef enum logic [1:0] {
    AXL_MW_IDLE  = 2'd0,  // no command being walked
    AXL_MW_LINES = 2'd1,  // line requests of the command
    AXL_MW_DRAIN = 2'd2,  // barrier: waiting for every line request's answer
    AXL_MW_SYNC  = 2'd3   // barrier: one AXL_OP_SYNC per bank
  } axl_mnt_walk_e;

  // A command as it waits in the queue, converted at the queue input. A set/way command and a
  // walk of the cache share one position format, the walk index {way, set, bank} with the bank
  // in the low bits; a range command of at most the cache's line count walks line addresses. A
  // range of more lines is a filtered walk of the cache: `first` and `last` then hold the range
  // bounds, and the walk covers every walk index.
  typedef struct packed {
    axl_pkg::axl_op_e              op;          // bank operation of every line request
    logic                          setway;      // positions are walk indices, not lines
    logic                          part_match;  // act only on lines of partition `part`
    logic [axl_pkg::PartW-1:0]     part;        // partition (by-partition commands)
    logic                          filter;      // filtered range walk: act only on lines in
                                                // [first, last]
    logic                          empty;       // no line request (range end below its start,
                                                // empty way mask, barrier command)
    logic                          barrier;     // ends with one AXL_OP_SYNC per bank
    logic [axl_pkg::MaxWays-1:0]   way_mask;    // ways walked (walk of the cache)
    logic [axl_pkg::LineAddrW-1:0] first;       // first position
    logic [axl_pkg::LineAddrW-1:0] last;        // last position, inclusive
  } axl_mnt_entry_t;

  // The fields of one request that vary; the request record is built from them at the output.
  typedef struct packed {
    axl_pkg::axl_op_e              op;           // bank operation
    logic                          setway;       // position is a walk index
    logic                          sync;         // barrier request to `bank`
    logic                          part_match;   // partition filter
    logic                          range_match;  // range filter (filtered range walk)
    logic [axl_pkg::PartW-1:0]     part;         // partition
    logic [axl_pkg::BankW-1:0]     bank;         // bank of a barrier request
    logic [axl_pkg::LineAddrW-1:0] pos;          // line address or walk index
    logic [axl_pkg::ReqTagW-1:0]   tag;          // {bank, credit slot}
  } axl_mnt_issue_t;

endpackage
