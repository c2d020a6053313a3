// Request crossbar, input side of one requester: a header queue and a write-data slot per bank,
// so that a request waiting for a busy bank never blocks the requester's requests to other
// banks.
//
// A request is accepted when the header queue of its bank has room and, for an operation that
// carries data (WRITE, ATOMIC, SPM_WRITE), that bank's data slot is free: in_ready_o depends on
// flops and on the request's bank and operation only. Each header queue (axl_fifo, QueueDepth
// entries, fall-through) passes a request to its bank's arbiter in the cycle it arrives when
// the queue is empty; a request taken in that cycle is stored nowhere. A request that waits is
// stored in its bank's queue and its data part, if any, in the bank's data slot, so a queue
// holds at most one operation with data and its head's data is always that slot's.
// out_hdr_o[k] is the head of queue k, out_data_o[k] the slot's data while it is busy and the
// input's otherwise.
// Latency: none from in_valid_i to out_valid_o[k] (combinational, empty queue). Throughput: one
// request accepted per cycle; one request per bank taken per cycle, on all banks at once.
// Order: requests to one bank leave in acceptance order (one FIFO per bank).
// With one bank there is no other bank to block, so nothing is stored: the request passes
// straight to the bank's arbiter and in_ready_o is that bank's take (out_ready_i[0]).
`include "axl_assert.svh"

module axl_xbar_voq #(
    parameter int unsigned NumBanks = 4,  // banks
    parameter int unsigned QueueDepth = 2,  // header entries per bank
    parameter bit HasData = 1'b1,  // 0: an auxiliary requester, no operation with data
    parameter axl_pkg::axl_src_e AuxSrc = axl_pkg::AXL_SRC_PF,  // its source, without HasData
    localparam int unsigned BankIdxW = axl_pkg::idx_w(NumBanks)  // bank index width
) (
    input  logic                                  clk_i,        // clock
    input  logic                                  rst_ni,       // asynchronous reset, low
    /* verilator lint_off UNUSEDSIGNAL */  // no queue storage and no clock gate with one bank
    input  logic                                  test_mode_i,  // scan test mode
    /* verilator lint_on UNUSEDSIGNAL */
    // Requester side
    input  logic                                  in_valid_i,   // request valid
    output logic                                  in_ready_o,   // request accepted
    input  axl_pkg::axl_req_cmd_t                 in_hdr_i,     // request header
    // Data part of the request; not read without HasData
    /* verilator lint_off UNUSEDSIGNAL */
    input  axl_pkg::axl_req_data_t                in_data_i,    // data part
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [BankIdxW-1:0] in_bank_i,    // its bank
    // Bank side: head of each bank's queue, to that bank's arbiter and stage
    output logic                   [NumBanks-1:0] out_valid_o,  // head valid
    input  logic                   [NumBanks-1:0] out_ready_i,  // head taken by the bank
    output axl_pkg::axl_req_cmd_t  [NumBanks-1:0] out_hdr_o,    // head header
    output axl_pkg::axl_req_data_t [NumBanks-1:0] out_data_o    // slot's or input's data
);

  import axl_pkg::*;
  import axl_xbar_pkg::*;

  // An auxiliary requester's queues hold the fields of xbar_aux_t only; the header is rebuilt
  // with the constant fields at the queue output.
  localparam int unsigned HdrW = HasData ? $bits(axl_req_cmd_t) : $bits(xbar_aux_t);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  logic                in_data_op;  // the input request carries data
  logic [NumBanks-1:0] q_empty;
  logic [NumBanks-1:0] q_push;  // request accepted into queue k (stored or passed through)
  logic [NumBanks-1:0] q_store;  // request stored in queue k

  assign in_data_op = HasData && op_has_data(in_hdr_i.op);

  if (NumBanks == 1) begin : gen_pass
    // One bank: the requester's own request register holds a request until the bank's arbiter
    // takes it, so a queue would only repeat it.
    assign in_ready_o     = out_ready_i[0];
    assign out_valid_o[0] = in_valid_i;
    assign out_hdr_o[0]   = in_hdr_i;
    assign out_data_o[0]  = HasData ? in_data_i : '0;
    assign q_empty        = 1'b1;
    assign q_push         = in_valid_i && out_ready_i[0];
    assign q_store        = 1'b0;
`ifndef AXL_ASSERT_OFF
    /* verilator lint_off SYNCASYNCNET */
    `AXL_ASSERT_NEVER(a_pass_ready, out_ready_i[0] && !in_valid_i)
    /* verilator lint_on SYNCASYNCNET */
`endif
  end else begin : gen_queued
    logic [HdrW-1:0] in_bits;  // queue entry of the input request
    logic [NumBanks-1:0] q_full;
    logic [NumBanks-1:0] slot_busy_q;  // data slot k holds the data of a stored request

    if (HasData) begin : gen_hdr_bits
      assign in_bits = in_hdr_i;
    end else begin : gen_aux_bits
      assign in_bits = hdr_to_aux(in_hdr_i);
    end
    assign in_ready_o = !q_full[in_bank_i] && (!in_data_op || !slot_busy_q[in_bank_i]);

    for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
      logic         [  HdrW-1:0] head_bits;
      axl_req_cmd_t              head;
      logic         [CountW-1:0] count;
      logic                      fifo_in_ready;

      assign q_push[k] = in_valid_i && in_ready_o && (in_bank_i == BankIdxW'(unsigned'(k)));

      axl_fifo #(
          .Width      (HdrW),
          .Depth      (QueueDepth),
          .FallThrough(1'b1)
      ) u_queue (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (q_push[k]),
          .in_ready_o (fifo_in_ready),
          .in_data_i  (in_bits),
          .out_valid_o(out_valid_o[k]),
          .out_ready_i(out_ready_i[k]),
          .out_data_o (head_bits),
          .count_o    (count)
      );

      if (HasData) begin : gen_head
        assign head = axl_req_cmd_t'(head_bits);
      end else begin : gen_aux_head
        assign head = join_aux(xbar_aux_t'(head_bits), AuxSrc);
      end
      assign q_full[k]  = (count == CountW'(QueueDepth));
      assign q_empty[k] = (count == '0);
      // Passed through when the empty queue's request is taken in the same cycle.
      assign q_store[k] = q_push[k] && !(q_empty[k] && out_ready_i[k]);

      // -------------------------------------------------------------------------------------------
      // Data slot of bank k
      // -------------------------------------------------------------------------------------------
      if (HasData) begin : gen_slot
        logic          slot_write;
        logic          slot_release;  // stored head with data taken: the slot frees
        logic          head_data_op;  // the stored head carries data: its data is the slot's
        axl_req_data_t slot_data_q;

        assign slot_write   = q_store[k] && in_data_op;
        assign head_data_op = !q_empty[k] && op_has_data(head.op);
        assign slot_release = out_valid_o[k] && out_ready_i[k] && head_data_op;

        // A slot freed in this cycle takes no new data before the next one (in_ready_o reads the
        // busy flop).
        always_ff @(posedge clk_i or negedge rst_ni) begin : p_slot_busy
          if (!rst_ni) begin
            slot_busy_q[k] <= 1'b0;
          end else if (slot_write) begin
            slot_busy_q[k] <= 1'b1;
          end else if (slot_release) begin
            slot_busy_q[k] <= 1'b0;
          end
        end

        axl_cg_reg #(
            .Width($bits(axl_req_data_t))
        ) u_slot_data (
            .clk_i(clk_i),
            .test_mode_i(test_mode_i),
            .en_i(slot_write),
            .d_i(in_data_i),
            .q_o(slot_data_q)
        );

        // A busy slot holds the data of the stored operation with data, the head's when the head
        // carries data; a free one none, so a head with data is then the input passing through.
        assign out_data_o[k] = slot_busy_q[k] ? slot_data_q : in_data_i;

`ifndef AXL_ASSERT_OFF
        // The assertion macros sample the asynchronous reset synchronously in "disable iff".
        /* verilator lint_off SYNCASYNCNET */
        `AXL_ASSERT_NEVER(a_slot_overwrite, slot_write && slot_busy_q[k])
        `AXL_ASSERT_NEVER(a_release_free, slot_release && !slot_busy_q[k])
        `AXL_ASSERT_NEVER(a_release_write, slot_release && slot_write)
        /* verilator lint_on SYNCASYNCNET */
`endif
      end else begin : gen_no_slot
        assign slot_busy_q[k] = 1'b0;
        assign out_data_o[k]  = '0;
      end

      assign out_hdr_o[k] = head;

`ifndef AXL_ASSERT_OFF
      // The assertion macros sample the asynchronous reset synchronously in "disable iff".
      /* verilator lint_off SYNCASYNCNET */
      `AXL_ASSERT_NEVER(a_push_refused, q_push[k] && !fifo_in_ready)
      `AXL_ASSERT(a_queue_bound, 32'(count) <= QueueDepth)
      // The data of a head with data is stable too; a head without data has none.
      `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o[k], out_ready_i[k], {
                            out_hdr_o[k], op_has_data(out_hdr_o[k].op) ? out_data_o[k] : '0})

      // Order per bank: a record of the accepted requests' (op, address, tag); the request taken
      // by bank k is always the oldest accepted for it. The same record counts the operations with
      // data held by queue k: at most one, and exactly one while the slot is busy.
      typedef struct packed {
        axl_op_e            op;
        logic [AddrW-1:0]   addr;
        logic [ReqTagW-1:0] tag;
      } order_t;
      order_t order_q   [$];
      order_t taken;
      int     data_held;
      assign taken = '{op: out_hdr_o[k].op, addr: out_hdr_o[k].addr, tag: out_hdr_o[k].tag};
      always @(posedge clk_i) begin : p_chk_order
        if (!rst_ni) begin
          order_q.delete();
        end else begin
          if (q_push[k]) begin
            order_q.push_back('{op: in_hdr_i.op, addr: in_hdr_i.addr, tag: in_hdr_i.tag});
          end
          if (out_valid_o[k] && out_ready_i[k]) begin
            a_order :
            assert ((order_q.size() > 0) && (order_q[0] == taken))
            else $error("Assertion a_order failed: bank %0d took a request out of order", k);
            if (order_q.size() > 0) begin
              void'(order_q.pop_front());
            end
          end
        end
      end
      always_comb begin
        data_held = 0;
        foreach (order_q[i]) begin
          if (op_has_data(order_q[i].op)) begin
            data_held++;
          end
        end
      end
      // Sampled before the clock edge: a queued operation with data always has its slot, and a
      // busy slot always belongs to a queued operation with data.
      `AXL_ASSERT(a_slot_held, !HasData || (data_held <= 1))
      `AXL_ASSERT(a_slot_owner, !HasData || (slot_busy_q[k] == (data_held == 1)))
      /* verilator lint_on SYNCASYNCNET */
`else
      logic unused_ready;
      assign unused_ready = fifo_in_ready;
`endif
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks >= 1, "NumBanks must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_depth, QueueDepth >= 1, "QueueDepth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_split, unsigned'($bits(axl_req_cmd_t)) - ReqCmdLocalW + unsigned'($bits
                  (axl_req_data_t)) == unsigned'($bits(axl_req_t)),
                  "the command and data parts must cover the request record")

`ifndef AXL_ASSERT_OFF
  `AXL_ASSERT_ONEHOT0(a_one_push, q_push)
  `AXL_ASSERT_NEVER(a_data_op_no_slot, in_valid_i && !HasData && op_has_data(in_hdr_i.op))
  // An auxiliary requester's header has only the fields of xbar_aux_t and its own source.
  `AXL_ASSERT(a_aux_hdr, in_valid_i && !HasData |-> (join_aux(hdr_to_aux(in_hdr_i), AuxSrc
                         ) == in_hdr_i))
  `AXL_ASSERT(a_bank_range, in_valid_i |-> 32'(in_bank_i) < NumBanks)
  `AXL_ASSERT_HANDSHAKE(a_in_stable, in_valid_i, in_ready_o, {in_hdr_i, in_data_op ? in_data_i : '0
                        })
  `AXL_ASSERT_KNOWN(a_known_ctrl, {in_ready_o, out_valid_o})

  // Cover points: a request is taken by one bank while another bank's queue holds a request
  // (no head-of-line blocking); two banks take requests of this requester in one cycle; a data
  // operation waits in a slot; a request is refused for a full queue or a busy slot.
  c_pass_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(out_valid_o & out_ready_i & q_empty) && |(~q_empty & ~out_ready_i));
  c_two_banks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !$onehot0(out_valid_o & out_ready_i));
  c_data_stored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_data_op && (|q_store));
  c_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o);
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
