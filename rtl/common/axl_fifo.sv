// Synchronous FIFO of Depth entries of Width bits (Depth need not be a power of two).
//
// FallThrough = 0: the head entry is read from a storage register; a push is visible at the
// output one cycle later, and a full FIFO accepts no push in the cycle it is popped, so
// in_ready_o depends on state only.
// FallThrough = 1: an empty FIFO passes in_data_i to the output in the same cycle, and a full
// FIFO that is popped accepts a push in that cycle (in_ready_o then follows out_ready_i).
//
// Handshakes: valid/ready on both sides. flush_i empties the FIFO at the next clock edge and
// takes priority over a push or a pop in the same cycle. count_o is the number of entries held.
// Storage: a clock-gated register group per entry (axl_cg_reg), loaded by a write to it and not
// reset; only pointers and the count are reset. Units with deep FIFOs build them on RAM.
`include "axl_assert.svh"

module axl_fifo #(
    parameter int unsigned Width = 8,  // payload width in bits
    parameter int unsigned Depth = 4,  // entries, 1 or more
    parameter bit FallThrough = 0,  // 1: empty FIFO passes input through combinationally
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

  localparam int unsigned PtrW = axl_pkg::idx_w(Depth);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [PtrW-1:0] PtrOne = 1;
  localparam logic [CountW-1:0] CountOne = 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_d, wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_d, rd_ptr_q;
  logic [CountW-1:0] count_d, count_q;
  logic empty;
  logic full;
  logic bypass;  // fall-through of the input while empty
  logic push;  // input accepted
  logic pop;  // output taken
  logic write;  // input stored in the array
  logic read;  // stored head entry consumed

  assign empty = (count_q == '0);
  assign full  = (count_q == FullCount);

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  if (FallThrough) begin : gen_ft
    assign bypass = empty && in_valid_i;
    assign in_ready_o = !full || out_ready_i;
    assign out_data_o = empty ? in_data_i : mem_q[rd_ptr_q];
  end else begin : gen_reg
    assign bypass = 1'b0;
    assign in_ready_o = !full;
    assign out_data_o = mem_q[rd_ptr_q];
  end

  assign out_valid_o = !empty || bypass;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  // A bypassed entry that is taken in the same cycle never enters the array.
  assign write = push && !(bypass && out_ready_i);
  assign read = pop && !empty;

  // ---------------------------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
    end else if (write) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + PtrOne;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      rd_ptr_d = '0;
    end else if (read) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrOne;
    end
  end

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (write && !read) begin
      count_d = count_q + CountOne;
    end else if (read && !write) begin
      count_d = count_q - CountOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Payload storage: one clock-gated register group per entry, loaded by a write to that entry
  // and not reset. The gate's enable (write pointer decode and push handshake) is timed by the
  // gate's setup check to the rising edge, like the data input of a flop.
  logic [Depth-1:0] entry_we;  // entry e takes in_data_i at the next edge

  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    localparam logic [PtrW-1:0] EntryPtr = PtrW'(unsigned'(e));

    assign entry_we[e] = write && !flush_i && (wr_ptr_q == EntryPtr);

    axl_cg_reg #(
        .Width(Width)
    ) u_entry (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (entry_we[e]),
        .d_i        (in_data_i),
        .q_o        (mem_q[e])
    );
  end

  assign count_o = count_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 1, "Depth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")

  // The bound is only checkable where the count register can encode values above Depth.
  if ((2 ** CountW) - 1 > Depth) begin : gen_count_bound
    `AXL_ASSERT(a_count_bound, count_q <= FullCount)
  end
  `AXL_ASSERT_NEVER(a_push_full, write && full && !read)
  `AXL_ASSERT_NEVER(a_pop_empty, read && empty)
  `AXL_ASSERT_ONEHOT0(a_entry_we_onehot, entry_we)
  `AXL_ASSERT(a_count_empty, (count_q == '0) == (rd_ptr_q == wr_ptr_q) || full)
  `AXL_ASSERT(a_out_stable, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                            (out_data_o))
  `AXL_ASSERT_KNOWN(a_known_ctrl, {in_ready_o, out_valid_o, count_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
