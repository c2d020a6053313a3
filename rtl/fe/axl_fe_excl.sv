// Exclusive access slots of the port front end: 8 slots of (ID, address, size, length) that name
// the bank's reservation of (port, slot). The pass or fail decision is the bank's, at its S3
// ordering point (architecture, "Exclusive accesses"); this unit pairs an exclusive write with
// the slot of the exclusive read of its ID.
// Read: a one-line exclusive read takes the slot of its ID, else the lowest free slot, else the
// slot at or after the round-robin victim pointer (set_slot_o, combinational); set_valid_i
// stores the attributes when the read's request is taken. Write: a one-line exclusive write
// whose attributes equal a valid slot's is sent with that slot (chk_slot_o); the check consumes
// the slot, which stays pinned until its bank has acknowledged the write (its S3 decision is
// made) or the write ends without a request (unpin_*). A read of another ID never takes a
// pinned slot nor the slot that the write at the AW queue head would take (chk_try_i): no read
// of another ID sets the bank's reservation of the slot before the write's decision (doc/fe.rst,
// "Exclusive slots"). chk_room_o keeps two slots unpinned for such reads.
// Latency: set_slot_o and chk_* are combinational (8 parallel compares); state changes at the
// edge. Handshakes: none (set, check and unpin are single-cycle events).
`include "axl_assert.svh"

module axl_fe_excl #(
    localparam int unsigned IdxW = axl_pkg::ExclSlotW
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, low
    input logic test_mode_i,  // scan test mode
    // Exclusive read
    input logic set_valid_i,  // the read's request is taken: store the slot
    input axl_fe_pkg::excl_rec_t set_i,  // its attributes
    output logic [IdxW-1:0] set_slot_o,  // the slot the read takes
    // Exclusive write at the AW queue head
    input logic chk_try_i,  // the head is a legal one-line exclusive write
    input logic chk_valid_i,  // ... and is loaded this cycle
    input axl_fe_pkg::excl_rec_t chk_i,  // its attributes
    output logic chk_pass_o,  // a slot matches
    output logic [IdxW-1:0] chk_slot_o,  // that slot
    output logic chk_room_o,  // the write may be loaded: its pin leaves two slots unpinned
    // Exclusive write acknowledged by its bank [0], or ended without a request [1]
    input logic [1:0] unpin_valid_i,  // acknowledged or dropped
    input logic [1:0][IdxW-1:0] unpin_slot_i  // its slot
);

  localparam int unsigned N = axl_pkg::ExclReservations;
  // Exclusive writes between check and acknowledgement: at most the port's write bursts.
  localparam int unsigned PinW = $clog2(axl_pkg::PortWrOutstanding + 1);
  localparam int unsigned CntW = $clog2(N + 1);  // pinned slot count
  localparam logic [PinW-1:0] PinOne = PinW'(1'b1);
  localparam logic [IdxW-1:0] IdxOne = IdxW'(1'b1);

  logic [N-1:0] valid_d, valid_q;
  axl_fe_pkg::excl_rec_t res_q[N];
  logic [N-1:0][PinW-1:0] pin_d, pin_q;
  logic [N-1:0] pinned;
  logic [N-1:0] chk_match;
  logic [N-1:0] id_match;
  logic [N-1:0] avoid;  // slots a read of another ID must not take
  logic [N-1:0] set_oh;
  logic [N-1:0] clr_oh;
  logic [N-1:0] inc_oh;
  logic [N-1:0] dec0_oh;
  logic [N-1:0] dec1_oh;
  logic [IdxW-1:0] free_idx;
  logic free_valid;
  logic [IdxW-1:0] id_idx;
  logic id_valid;
  logic [IdxW-1:0] chk_idx;
  logic [N-1:0] rot;  // candidates rotated so that the victim pointer is bit 0
  logic [IdxW-1:0] rot_idx;
  logic rot_valid;
  logic [IdxW-1:0] victim_d, victim_q;
  logic use_victim;
  logic [CntW-1:0] n_pinned;  // slots pinned now

  // ---------------------------------------------------------------------------------------------
  // Check of an exclusive write
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_chk
    for (int unsigned r = 0; r < N; r++) begin
      chk_match[r] = valid_q[r] && (res_q[r] == chk_i);
      pinned[r] = (pin_q[r] != '0);
    end
  end

  axl_prio_enc #(
      .N(N)
  ) u_chk_enc (
      .in_i   (chk_match),
      .idx_o  (chk_idx),
      .valid_o(chk_pass_o)
  );

  assign chk_slot_o = chk_idx;

  // A pinned slot stays pinned for a bank round trip. A check that would pin a slot beyond
  // N - 2 waits at the AW queue head until an acknowledgement unpins one: with at most N - 2
  // slots pinned and one more avoided for the AW head, a read of another ID always finds a
  // slot that no exclusive write is using.
  always_comb begin : p_n_pinned
    n_pinned = '0;
    for (int unsigned r = 0; r < N; r++) begin
      n_pinned = n_pinned + CntW'(pinned[r]);
    end
  end

  assign chk_room_o = !chk_pass_o || pinned[chk_idx] || (32'(n_pinned) < N - 2);
  assign clr_oh = (chk_valid_i && chk_pass_o) ? chk_match : '0;
  assign inc_oh = clr_oh;

  // ---------------------------------------------------------------------------------------------
  // Slot of an exclusive read
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_id_match
    for (int unsigned r = 0; r < N; r++) begin
      id_match[r] = valid_q[r] && (res_q[r].id == set_i.id);
    end
  end

  assign avoid = pinned | (chk_try_i ? chk_match : '0);

  axl_prio_enc #(
      .N(N)
  ) u_id_enc (
      .in_i   (id_match),
      .idx_o  (id_idx),
      .valid_o(id_valid)
  );

  axl_prio_enc #(
      .N(N)
  ) u_free_enc (
      .in_i   (~valid_q & ~avoid),
      .idx_o  (free_idx),
      .valid_o(free_valid)
  );

  // Victim: the first slot at or after the pointer that is not avoided. At most N - 2 slots are
  // pinned (chk_room_o) and one more is at the AW head, so at least one remains.
  always_comb begin : p_rot
    for (int unsigned r = 0; r < N; r++) begin
      rot[r] = !avoid[(IdxW'(r)+victim_q)];
    end
  end

  axl_prio_enc #(
      .N(N)
  ) u_rot_enc (
      .in_i   (rot),
      .idx_o  (rot_idx),
      .valid_o(rot_valid)
  );

  always_comb begin : p_set
    use_victim = 1'b0;
    if (id_valid) begin
      set_slot_o = id_idx;
    end else if (free_valid) begin
      set_slot_o = free_idx;
    end else begin
      set_slot_o = rot_idx + victim_q;
      use_victim = 1'b1;
    end
    set_oh = '0;
    if (set_valid_i) set_oh[set_slot_o] = 1'b1;
    victim_d = victim_q;
    if (set_valid_i && use_victim) victim_d = set_slot_o + IdxOne;
  end

  // A set in the same cycle as the check of the same slot (same ID) wins: the read's request is
  // taken now, ahead of the write's, so the bank sees the read first.
  assign valid_d = (valid_q & ~clr_oh) | set_oh;

  always_comb begin : p_pin
    dec0_oh = '0;
    dec1_oh = '0;
    if (unpin_valid_i[0]) dec0_oh[unpin_slot_i[0]] = 1'b1;
    if (unpin_valid_i[1]) dec1_oh[unpin_slot_i[1]] = 1'b1;
    for (int unsigned r = 0; r < N; r++) begin
      pin_d[r] = pin_q[r] + (inc_oh[r] ? PinOne : '0) - (dec0_oh[r] ? PinOne : '0) -
          (dec1_oh[r] ? PinOne : '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      valid_q  <= '0;
      pin_q    <= '0;
      victim_q <= '0;
    end else begin
      valid_q  <= valid_d;
      pin_q    <= pin_d;
      victim_q <= victim_d;
    end
  end

  // The attributes of each slot are one clock-gated group: the set, which depends on the AR
  // inputs through the read splitter, drives one gate enable per slot.
  for (genvar r = 0; r < N; r++) begin : gen_res
    axl_cg_reg #(
        .Width($bits(axl_fe_pkg::excl_rec_t))
    ) u_res (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (set_oh[r]),
        .d_i        (set_i),
        .q_o        (res_q[r])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_slots, N == (1 << IdxW), "slot count must fill the slot index")
  `AXL_ASSERT_ONEHOT0(a_set_onehot, set_oh)
  // At most one slot per ID, so a check matches at most one slot.
  `AXL_ASSERT_ONEHOT0(a_chk_onehot, chk_match)
  `AXL_ASSERT_ONEHOT0(a_id_onehot, id_match)
  `AXL_ASSERT(a_victim_found, set_valid_i && !id_valid && !free_valid |-> rot_valid)
  // A read of another ID never takes a slot that an exclusive write is using.
  `AXL_ASSERT(a_set_not_pinned, set_valid_i && !id_valid |-> !avoid[set_slot_o])
  logic [PinW:0] pin_chk_next;  // pin count of the checked slot after this cycle
  assign pin_chk_next = {1'b0, pin_q[chk_slot_o]} + (PinW + 1)'(1'b1) -
      (PinW + 1)'(unpin_valid_i[0] && (unpin_slot_i[0] == chk_slot_o)) -
      (PinW + 1)'(unpin_valid_i[1] && (unpin_slot_i[1] == chk_slot_o));
  `AXL_ASSERT_NEVER(a_pin_overflow, chk_valid_i && chk_pass_o && pin_chk_next[PinW])
  `AXL_ASSERT(a_chk_room, chk_valid_i |-> chk_room_o)
  `AXL_ASSERT(a_pinned_bound, 32'(n_pinned) <= N - 2)
  `AXL_ASSERT_NEVER(a_pin_underflow0, unpin_valid_i[0] && (pin_q[unpin_slot_i[0]] == '0))
  `AXL_ASSERT_NEVER(a_pin_underflow1, unpin_valid_i[1] && (pin_q[unpin_slot_i[1]] == '0))
  logic unpin_same;  // both unpins name one slot
  assign unpin_same = (unpin_valid_i == 2'b11) && (unpin_slot_i[0] == unpin_slot_i[1]);
  `AXL_ASSERT_NEVER(a_pin_underflow2, unpin_same && (pin_q[unpin_slot_i[0]] < PinW'(2'd2)))
  `AXL_ASSERT(a_chk_only_tried, chk_valid_i |-> chk_try_i)
  `AXL_ASSERT_KNOWN(a_known, {chk_pass_o, valid_q, pin_q})
  /* verilator lint_on SYNCASYNCNET */

endmodule
