// Synchronous FIFO of Depth entries of Width bits whose entries beyond the first two are held in
// an axl_ram_2p (Depth - 2 words); the two oldest are in flops. At its ports it behaves as
// axl_fifo with FallThrough = 0, cycle for cycle: out_valid_o and out_data_o come from the head
// register, a push into an empty FIFO is at the output one cycle later, a full FIFO accepts no
// push in the cycle it is popped, and in_ready_o depends on state only.
//
// Order of the entries: head register (out_data_o), prefetch register, the RAM read in flight
// (data on the RAM's read port one cycle after the read), then the RAM. An entry is in the RAM
// only while the head and one of the prefetch register or the read in flight are occupied, so a
// pop with entries in the RAM reads the oldest of them in the same cycle, and its data lands in
// the head or prefetch register at the next edge: one push and one pop per cycle at every fill
// level. A push goes into the output registers directly while the RAM is empty and they have
// room. The RAM's read data reaches out_data_o only through a register.
//
// Handshakes: valid/ready on both sides. flush_i empties the FIFO at the next clock edge and
// takes priority over a push or a pop in the same cycle. count_o is the number of entries held.
// Payload (registers and RAM) is not reset; only valids, counts and pointers are.
`include "axl_assert.svh"

module axl_fifo_ram #(
    parameter int unsigned Width = 8,  // payload width in bits
    parameter int unsigned Depth = 4,  // entries, 2 or more
    // Passed to axl_ram_2p: with AXL_ASAP7 the RAM part is on macros above this many bits; 0
    // puts it on macros whatever its size.
    parameter int unsigned FlopMaxBits = 0,
    localparam int unsigned CountW = unsigned'($clog2(Depth + 1))  // width of count_o
) (
    input  logic              clk_i,        // clock
    input  logic              rst_ni,       // asynchronous reset, active low
    input  logic              test_mode_i,  // scan test mode
    input  logic              flush_i,      // synchronous clear of all entries
    // Push side
    input  logic              in_valid_i,   // push request
    output logic              in_ready_o,   // space available
    input  logic [ Width-1:0] in_data_i,    // push payload
    // Pop side
    output logic              out_valid_o,  // head entry available
    input  logic              out_ready_i,  // consumer takes the head entry
    output logic [ Width-1:0] out_data_o,   // head payload
    // Status
    output logic [CountW-1:0] count_o       // entries held
);

  // Entries held in the RAM: all but the head and prefetch registers.
  localparam int unsigned RamDepth = (Depth > 2) ? Depth - 2 : 0;
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [CountW-1:0] RamFullCount = CountW'(RamDepth);
  localparam logic [CountW-1:0] CountOne = 1;

  logic [CountW-1:0] count_d, count_q;  // entries held
  logic [CountW-1:0] ram_cnt_d, ram_cnt_q;  // entries in the RAM, not yet read
  logic head_valid_d, head_valid_q;  // head register occupied
  logic prf_valid_d, prf_valid_q;  // prefetch register occupied
  logic rd_pend_d, rd_pend_q;  // a RAM read was issued last cycle: its data is on the read port
  logic             push;  // input accepted
  logic             pop;  // head entry taken
  logic             ram_empty;
  logic             stage_full;  // head and one of prefetch or read in flight occupied
  logic             bypass;  // the push goes into the head or prefetch register
  logic             ram_we;  // the push is written into the RAM
  logic             ram_re;  // the oldest RAM entry is read
  logic [Width-1:0] ram_rdata;  // read data, one cycle after ram_re

  assign in_ready_o = (count_q != FullCount);
  assign out_valid_o = head_valid_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = head_valid_q && out_ready_i;
  assign ram_empty = (ram_cnt_q == '0);
  assign stage_full = head_valid_q && (prf_valid_q || rd_pend_q);

  // A push bypasses the RAM only when no older entry is in the RAM and the output registers have
  // room after this cycle's pop and the landing of the read in flight. While the RAM holds
  // entries the output stage is full, so every pop must read the RAM for the next entry in the
  // same cycle: the pop after a pop then finds that entry in the head register.
  assign bypass = push && ram_empty && (!stage_full || pop);
  assign ram_we = push && !bypass && !flush_i;
  assign ram_re = pop && !ram_empty && !flush_i;

  // ---------------------------------------------------------------------------------------------
  // Output registers: landing order at an edge is the entry kept in (or moved up from) the
  // prefetch register, then the read in flight, then the bypassed push.
  // ---------------------------------------------------------------------------------------------
  logic             head_keep;  // the head stays (not popped)
  logic             head_shift;  // the prefetch entry moves into the head
  logic             head_free;  // the head takes the next landing entry, if any
  logic             prf_keep;  // the prefetch entry stays
  logic             head_en;
  logic [Width-1:0] head_d;
  logic [Width-1:0] head_q;
  logic             prf_en;
  logic             prf_from_ram;  // the prefetch register takes the read data
  logic [Width-1:0] prf_d;
  logic [Width-1:0] prf_q;

  assign head_keep  = head_valid_q && !pop;
  assign head_shift = pop && prf_valid_q;
  assign head_free  = !head_valid_q || (pop && !prf_valid_q);
  assign prf_keep   = head_keep && prf_valid_q;

  always_comb begin
    head_valid_d = head_keep || head_shift || (head_free && (rd_pend_q || bypass));
    if (flush_i) begin
      head_valid_d = 1'b0;
    end
  end

  // The head takes the first landing entry; the prefetch register the one behind it.
  always_comb begin
    if (head_free) begin
      prf_valid_d = prf_keep || (rd_pend_q && bypass);
    end else begin
      prf_valid_d = prf_keep || rd_pend_q || bypass;
    end
    if (flush_i) begin
      prf_valid_d = 1'b0;
    end
  end

  assign head_en = head_shift || (head_free && (rd_pend_q || bypass));
  assign head_d = head_shift ? prf_q : (rd_pend_q ? ram_rdata : in_data_i);
  assign prf_en = !prf_keep && (head_free ? (rd_pend_q && bypass) : (rd_pend_q || bypass));
  assign prf_from_ram = !head_free && rd_pend_q;
  assign prf_d = prf_from_ram ? ram_rdata : in_data_i;

  axl_cg_reg #(
      .Width(Width)
  ) u_head (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (head_en),
      .d_i        (head_d),
      .q_o        (head_q)
  );

  axl_cg_reg #(
      .Width(Width)
  ) u_prf (
      .clk_i      (clk_i),
      .test_mode_i(test_mode_i),
      .en_i       (prf_en),
      .d_i        (prf_d),
      .q_o        (prf_q)
  );

  assign out_data_o = head_q;

  // ---------------------------------------------------------------------------------------------
  // Counts and the read in flight
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + CountOne;
    end else if (pop && !push) begin
      count_d = count_q - CountOne;
    end
  end

  always_comb begin
    ram_cnt_d = ram_cnt_q;
    if (flush_i) begin
      ram_cnt_d = '0;
    end else if (ram_we && !ram_re) begin
      ram_cnt_d = ram_cnt_q + CountOne;
    end else if (ram_re && !ram_we) begin
      ram_cnt_d = ram_cnt_q - CountOne;
    end
  end

  assign rd_pend_d = ram_re;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      count_q      <= '0;
      ram_cnt_q    <= '0;
      head_valid_q <= 1'b0;
      prf_valid_q  <= 1'b0;
      rd_pend_q    <= 1'b0;
    end else begin
      count_q      <= count_d;
      ram_cnt_q    <= ram_cnt_d;
      head_valid_q <= head_valid_d;
      prf_valid_q  <= prf_valid_d;
      rd_pend_q    <= rd_pend_d;
    end
  end

  assign count_o = count_q;

  // ---------------------------------------------------------------------------------------------
  // RAM: a circular buffer of RamDepth words (none when Depth is 2)
  // ---------------------------------------------------------------------------------------------
  if (RamDepth > 0) begin : gen_ram
    localparam int unsigned PtrW = axl_pkg::idx_w(RamDepth);
    localparam logic [PtrW-1:0] LastPtr = PtrW'(RamDepth - 1);
    localparam logic [PtrW-1:0] PtrOne = 1;

    logic [PtrW-1:0] wr_ptr_d, wr_ptr_q;
    logic [PtrW-1:0] rd_ptr_d, rd_ptr_q;

    always_comb begin
      wr_ptr_d = wr_ptr_q;
      if (flush_i) begin
        wr_ptr_d = '0;
      end else if (ram_we) begin
        wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + PtrOne;
      end
    end

    always_comb begin
      rd_ptr_d = rd_ptr_q;
      if (flush_i) begin
        rd_ptr_d = '0;
      end else if (ram_re) begin
        rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrOne;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_ptr
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        wr_ptr_q <= wr_ptr_d;
        rd_ptr_q <= rd_ptr_d;
      end
    end

    axl_ram_2p #(
        .Width      (Width),
        .Depth      (RamDepth),
        .FlopMaxBits(FlopMaxBits)
    ) u_ram (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .we_i       (ram_we),
        .waddr_i    (wr_ptr_q),
        .wdata_i    (in_data_i),
        .re_i       (ram_re),
        .raddr_i    (rd_ptr_q),
        .rdata_o    (ram_rdata)
    );

    // A read needs an entry in the RAM and a write into a full RAM a full FIFO, so one address
    // is never read and written in one cycle.
    // The assertion macros sample the asynchronous reset synchronously in "disable iff".
    /* verilator lint_off SYNCASYNCNET */
    `AXL_ASSERT_NEVER(a_ram_rw_distinct, ram_we && ram_re && (wr_ptr_q == rd_ptr_q))
    /* verilator lint_on SYNCASYNCNET */
  end else begin : gen_no_ram
    // Depth 2: no entry is ever written to or read from a RAM (checked below).
    assign ram_rdata = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 2, "Depth must be at least 2")
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_flop_max, FlopMaxBits <= 4096,
                  "FlopMaxBits must not exceed the flow's 4,096-bit flop array limit")

`ifndef AXL_ASSERT_OFF
  logic [CountW-1:0] chk_held;  // entries in the registers, in flight and in the RAM
  assign chk_held = CountW'(head_valid_q) + CountW'(prf_valid_q) + CountW'(rd_pend_q) + ram_cnt_q;
`endif

  // The bound is only checkable where the count register can encode values above Depth.
  if ((2 ** CountW) - 1 > Depth) begin : gen_count_bound
    `AXL_ASSERT(a_count_bound, count_q <= FullCount)
  end
  `AXL_ASSERT_NEVER(a_push_full, ram_we && (ram_cnt_q == RamFullCount))
  `AXL_ASSERT_NEVER(a_pop_empty, pop && (count_q == '0))
  `AXL_ASSERT(a_count_sum, count_q == chk_held)
  `AXL_ASSERT(a_head_valid, head_valid_q == (count_q != '0))
  `AXL_ASSERT(a_stage_order,
              ((prf_valid_q || rd_pend_q) -> head_valid_q) && !(prf_valid_q && rd_pend_q))
  `AXL_ASSERT(a_ram_behind_stage, !ram_empty |-> stage_full)
  `AXL_ASSERT(a_ram_bound, ram_cnt_q <= RamFullCount)
  `AXL_ASSERT(a_out_stable, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                            (out_data_o))
  `AXL_ASSERT_KNOWN(a_known_ctrl, {in_ready_o, out_valid_o, count_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
