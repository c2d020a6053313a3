// Request crossbar, input side of one requester: virtual output queues over a header buffer
// shared by the requester's banks, so that requests waiting for a busy bank never block the
// requester's requests to other banks until every buffer entry holds a waiting request.
//
// A request is accepted when the buffer has a free entry and, for an operation that carries
// data (WRITE, ATOMIC, SPM_WRITE), its bank's data slot is free: in_ready_o depends on flops and
// on the request's bank and operation only. While its bank's order queue is empty the request
// is presented to that bank's arbiter in the cycle it arrives; one taken in that cycle is
// stored nowhere. A request that waits is written into the lowest free buffer entry, the
// entry's index into its bank's order queue (axl_fifo of BufDepth indices) and its data part,
// if any, into the bank's data slot, so a bank's waiting requests hold at most one operation
// with data and its head's data is always that slot's. out_hdr_o[k] is the entry named by the
// head of order queue k (the input while that queue is empty); a take pops the index and frees
// the entry and, for a head with data, the slot at that edge.
// Latency: none from in_valid_i to out_valid_o[k] (empty order queue). Throughput: one request
// accepted per cycle; one request per bank taken per cycle, on all banks at once.
// Order: requests to one bank leave in acceptance order (one order queue per bank).
// With one bank there is no other bank to block, so nothing is stored: the request passes
// straight to the bank's arbiter and in_ready_o is that bank's take (out_ready_i[0]).
`include "axl_assert.svh"

module axl_xbar_voq #(
    parameter int unsigned NumBanks = 4,  // banks
    parameter int unsigned BufDepth = 8,  // header buffer entries, shared by the banks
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

  // An auxiliary requester's buffer entries hold the fields of xbar_aux_t only; the header is
  // rebuilt with the constant fields at the head.
  localparam int unsigned HdrW = HasData ? $bits(axl_req_cmd_t) : $bits(xbar_aux_t);
  localparam int unsigned EntIdxW = idx_w(BufDepth);  // buffer entry index width
  localparam int unsigned CountW = $clog2(BufDepth + 1);  // order queue count width

  logic                in_data_op;  // the input request carries data
  logic [NumBanks-1:0] q_empty;  // order queue k holds no index
  logic [NumBanks-1:0] q_push;  // request of bank k accepted (stored or passed through)
  logic [NumBanks-1:0] q_store;  // request of bank k stored in the buffer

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
    logic [HdrW-1:0] in_bits;  // buffer entry of the input request
    logic [NumBanks-1:0] slot_busy_q;  // data slot k holds the data of a stored request

    // Buffer entries and their free flops
    logic [HdrW-1:0] buf_q[BufDepth];  // header of a waiting request
    logic [BufDepth-1:0] free_q;  // entry holds no waiting request
    logic [BufDepth-1:0] free_d;
    logic any_free;  // some entry is free: the buffer takes a request
    logic [EntIdxW-1:0] alloc_idx;  // lowest free entry, written by every accepted request
    logic accept;  // the input request is accepted (stored or passed through)
    logic store;  // the input request is stored in this cycle
    logic [BufDepth-1:0] alloc_write;  // one-hot: the entry written in this cycle
    logic [BufDepth-1:0] alloc;  // one-hot: the entry taken by a store
    logic [BufDepth-1:0] take_ent[NumBanks];  // one-hot: the entry whose request bank k takes
    logic [BufDepth-1:0] release_ent;  // entries whose request a bank takes in this cycle

    // Order queues: entry indices per bank, oldest at the head
    logic [NumBanks-1:0] ord_valid;  // order queue k holds an index
    logic [NumBanks-1:0] ord_pop;  // the head of order queue k is taken
    logic [EntIdxW-1:0] ord_head[NumBanks];  // entry of the head request of bank k
    logic [CountW-1:0] ord_count[NumBanks];  // indices held by order queue k
    logic [NumBanks-1:0] ord_ready;  // order queue k has room (always, by the free count)

    if (HasData) begin : gen_hdr_bits
      assign in_bits = in_hdr_i;
    end else begin : gen_aux_bits
      assign in_bits = hdr_to_aux(in_hdr_i);
    end
    assign in_ready_o = any_free && (!in_data_op || !slot_busy_q[in_bank_i]);

    // ---------------------------------------------------------------------------------------------
    // Entry allocation and release
    // ---------------------------------------------------------------------------------------------
    axl_prio_enc #(
        .N(BufDepth)
    ) u_alloc (
        .in_i   (free_q),
        .idx_o  (alloc_idx),
        .valid_o(any_free)
    );

    assign accept = in_valid_i && in_ready_o;
    assign store  = |q_store;

    // Every accepted request is written into the lowest free entry, and only a stored one takes
    // it (clears its free flop): a request that passes through leaves a copy in an entry that
    // stays free and that no order queue names. The entries' clock-gate enables so depend on
    // flops and in_valid_i only, not on the bank's grant.
    always_comb begin : p_alloc
      for (int unsigned e = 0; e < BufDepth; e++) begin
        alloc_write[e] = accept && (alloc_idx == EntIdxW'(e));
      end
    end
    // A stored request is always accepted, so it takes the entry written in this cycle.
    assign alloc = store ? alloc_write : '0;

    // A bank takes at most one entry per cycle; different banks never name one entry.
    always_comb begin : p_release
      release_ent = '0;
      for (int unsigned k = 0; k < NumBanks; k++) begin
        for (int unsigned e = 0; e < BufDepth; e++) begin
          take_ent[k][e] = ord_pop[k] && (ord_head[k] == EntIdxW'(e));
        end
        release_ent = release_ent | take_ent[k];
      end
    end

    // An entry released in this cycle is allocated from the next one (alloc reads free_q), so
    // alloc and release_ent never share an entry.
    assign free_d = (free_q & ~alloc) | release_ent;

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_free
      if (!rst_ni) begin
        free_q <= '1;
      end else begin
        free_q <= free_d;
      end
    end

    for (genvar e = 0; e < BufDepth; e++) begin : gen_entry
      axl_cg_reg #(
          .Width(HdrW)
      ) u_entry (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .en_i       (alloc_write[e]),
          .d_i        (in_bits),
          .q_o        (buf_q[e])
      );
    end

    for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
      logic         [HdrW-1:0] head_bits;
      axl_req_cmd_t            head;

      assign q_push[k]  = accept && (in_bank_i == BankIdxW'(unsigned'(k)));
      assign q_empty[k] = !ord_valid[k];
      // Passed through when the bank's order queue is empty and the bank takes it in this cycle.
      assign q_store[k] = q_push[k] && !(q_empty[k] && out_ready_i[k]);
      assign ord_pop[k] = ord_valid[k] && out_ready_i[k];

      axl_fifo #(
          .Width      (EntIdxW),
          .Depth      (BufDepth),
          .FallThrough(1'b0)
      ) u_order (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (q_store[k]),
          .in_ready_o (ord_ready[k]),
          .in_data_i  (alloc_idx),
          .out_valid_o(ord_valid[k]),
          .out_ready_i(ord_pop[k]),
          .out_data_o (ord_head[k]),
          .count_o    (ord_count[k])
      );

      assign out_valid_o[k] = ord_valid[k] || q_push[k];
      assign head_bits = ord_valid[k] ? buf_q[ord_head[k]] : in_bits;

      if (HasData) begin : gen_head
        assign head = axl_req_cmd_t'(head_bits);
      end else begin : gen_aux_head
        assign head = join_aux(xbar_aux_t'(head_bits), AuxSrc);
      end

      // -------------------------------------------------------------------------------------------
      // Data slot of bank k
      // -------------------------------------------------------------------------------------------
      if (HasData) begin : gen_slot
        logic          slot_load;  // an operation with data of bank k is accepted
        logic          slot_write;  // an operation with data of bank k is stored: the slot holds
        logic          slot_release;  // stored head with data taken: the slot frees
        logic          head_data_op;  // the stored head carries data: its data is the slot's
        axl_req_data_t slot_data_q;

        // The slot loads the data of every accepted operation with data of bank k (it is free
        // then, by in_ready_o) and is held only by a stored one: its clock-gate enable does not
        // wait for the bank's grant.
        assign slot_load    = q_push[k] && in_data_op;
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
            .en_i(slot_load),
            .d_i(in_data_i),
            .q_o(slot_data_q)
        );

        // A busy slot holds the data of the stored operation with data, the head's when the head
        // carries data; a free one none, so a head with data is then the input passing through.
        assign out_data_o[k] = slot_busy_q[k] ? slot_data_q : in_data_i;

`ifndef AXL_ASSERT_OFF
        // The assertion macros sample the asynchronous reset synchronously in "disable iff".
        /* verilator lint_off SYNCASYNCNET */
        `AXL_ASSERT_NEVER(a_slot_overwrite, slot_load && slot_busy_q[k])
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
      `AXL_ASSERT_NEVER(a_push_refused, q_store[k] && !ord_ready[k])
      `AXL_ASSERT(a_queue_bound, 32'(ord_count[k]) <= BufDepth)
      // The data of a head with data is stable too; a head without data has none.
      `AXL_ASSERT_HANDSHAKE(a_out_stable, out_valid_o[k], out_ready_i[k], {
                            out_hdr_o[k], op_has_data(out_hdr_o[k].op) ? out_data_o[k] : '0})

      // Order per bank: a record of the accepted requests' (op, address, tag); the request taken
      // by bank k is always the oldest accepted for it. The same record counts the operations with
      // data waiting for bank k: at most one, and exactly one while the slot is busy.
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
      // Sampled before the clock edge: a waiting operation with data always has its slot, and a
      // busy slot always belongs to a waiting operation with data.
      `AXL_ASSERT(a_slot_held, !HasData || (data_held <= 1))
      `AXL_ASSERT(a_slot_owner, !HasData || (slot_busy_q[k] == (data_held == 1)))
      /* verilator lint_on SYNCASYNCNET */
`else
      logic unused_ready;
      assign unused_ready = ord_ready[k];
`endif
    end

`ifndef AXL_ASSERT_OFF
    // The assertion macros sample the asynchronous reset synchronously in "disable iff".
    /* verilator lint_off SYNCASYNCNET */
    // Every entry is free or named by exactly one order queue: the free entries and the indices
    // held by the order queues add up to BufDepth, every accepted request (a passing one too) is
    // written into a free entry, a take releases an entry that is not free, and no two banks
    // release one entry in a cycle.
    int unsigned held_total;
    // Entries taken, summed over the banks: more than release_ent holds if two banks name one.
    int unsigned take_total;
    always_comb begin : p_chk_held
      held_total = unsigned'($countones(free_q));
      take_total = 0;
      for (int unsigned k = 0; k < NumBanks; k++) begin
        held_total += 32'(ord_count[k]);
        take_total += unsigned'($countones(take_ent[k]));
      end
    end
    `AXL_ASSERT(a_entries_conserved, held_total == BufDepth)
    `AXL_ASSERT_NEVER(a_alloc_free, accept && !free_q[alloc_idx])
    `AXL_ASSERT_ONEHOT0(a_alloc_onehot, alloc_write)
    `AXL_ASSERT_NEVER(a_release_busy, |(release_ent & free_q))
    `AXL_ASSERT(a_release_one, take_total == unsigned'($countones(release_ent)))

    // Cover points: every entry holds a waiting request; one bank's requests hold more than half
    // of the entries (the sharing that fixed per-bank queues would not allow).
    c_buf_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !any_free);
    for (genvar k = 0; k < NumBanks; k++) begin : gen_cov_bank
      c_bank_deep :
      cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(ord_count[k]) > BufDepth / 2);
    end
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks >= 1, "NumBanks must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_depth, BufDepth >= 1, "BufDepth must be at least 1")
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

  // Cover points: a request is taken by one bank while another bank's requests wait (no
  // head-of-line blocking); two banks take requests of this requester in one cycle; a data
  // operation waits in a slot; a request is refused for a full buffer or a busy slot.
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
