// Request multiplexer of the port front end: round-robin between read and write line
// requests, bank selection, and the request register toward the crossbar.
//
// Each request leaves with its bank chosen (req.bank_valid set): a scratchpad request keeps the
// bank of its window slot, every other request gets the XOR hash of its line address under
// hash_mask_i, computed on each source before the multiplexer so that the crossbar arbitrates
// on a registered bank index. The request register is a spill register: one request per cycle,
// and its input ready comes from a flop, so the crossbar's arbitration never reaches the read
// splitter, the reorder buffer or the write assembler in the same cycle. The arbiter moves its
// pointer only on a load, so a waiting source is served within two loads; requests leave in the
// order they enter the register. The register holds request headers only: the payload of a
// write or atomic stays in the write assembler's payload store, whose oldest entry belongs to
// the oldest write request in the register; it is joined to the header on req_o while that
// request is in the output entry, and released (wr_pay_pop_o) when the request is taken.
// Latency: one cycle (source -> request register -> req_o).
// Handshakes: valid/ready on both sides; req_valid_o and req_o come from the register (and,
// for a write, the payload store's registered head).
`include "axl_assert.svh"

module axl_fe_req_mux #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway  // configuration
) (
    input  logic                                                 clk_i,         // clock
    input  logic                                                 rst_ni,        // async reset, low
    input  logic                                                 test_mode_i,   // scan test mode
    // Bank hash masks (csr_i.hash_mask)
    input  logic                   [1:0][axl_pkg::HashMaskW-1:0] hash_mask_i,   // hash masks
    // Read line requests
    input  logic                                                 rd_valid_i,    // read request
    output logic                                                 rd_ready_o,    // read taken
    input  axl_pkg::axl_req_cmd_t                                rd_req_i,      // read request
    // Write and atomic line requests
    input  logic                                                 wr_valid_i,    // write request
    output logic                                                 wr_ready_o,    // write taken
    input  axl_pkg::axl_req_cmd_t                                wr_req_i,      // write request
    input  axl_pkg::axl_req_data_t                               wr_pay_i,      // oldest payload
    output logic                                                 wr_pay_pop_o,  // its request taken
    // Toward the crossbar
    output logic                                                 req_valid_o,   // request valid
    input  logic                                                 req_ready_i,   // request taken
    output axl_pkg::axl_req_t                                    req_o          // request
);

  import axl_pkg::*;

  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);  // hashed bank-select bits
  localparam int unsigned EntW = 1 + $bits(axl_pkg::axl_req_cmd_t);  // request register entry

  // Bank of a request (architecture, "Bank hash"): bank[i] = line[i] ^ ^(line[b+31:b] & mask[i])
  // with line = addr[AddrW-1:OffW]; one 32-bit AND and a five-level XOR tree per bit. A request
  // with bank_valid (scratchpad) keeps its bank.
  function automatic axl_pkg::axl_req_cmd_t with_bank(axl_pkg::axl_req_cmd_t req,
                                                      logic [1:0][HashMaskW-1:0] mask);
    axl_pkg::axl_req_cmd_t out;
    out = req;
    if (!req.bank_valid) begin
      out.bank = bank_hash(req.addr[AddrW-1:OffW], mask, BankSelW);
    end
    out.bank_valid = 1'b1;
    return out;
  endfunction

  logic prio_wr_d, prio_wr_q;  // the write source wins when both request (the last was a read)
  logic rd_load;  // the read request enters the register
  logic wr_load;  // the write request enters the register
  logic gnt_valid;  // a request enters the register
  logic reg_ready;  // request register has room (a flop)
  axl_pkg::axl_req_cmd_t rd_routed;
  axl_pkg::axl_req_cmd_t wr_routed;
  axl_pkg::axl_req_cmd_t reg_in;
  logic reg_in_wr;  // the loaded request is a write (its payload is in the payload store)

  // Round robin of two: the source that did not load last wins when both request; the priority
  // moves only on a load. Each source's ready depends on the register and on the other
  // source's valid, never on its own valid, so the read splitter's allocation does not wait for
  // its own request's way through the arbitration.
  assign rd_ready_o = reg_ready && (!wr_valid_i || !prio_wr_q);
  assign wr_ready_o = reg_ready && (!rd_valid_i || prio_wr_q);
  assign rd_load = rd_valid_i && rd_ready_o;
  assign wr_load = wr_valid_i && wr_ready_o;
  assign gnt_valid = rd_load || wr_load;

  always_comb begin : p_prio
    prio_wr_d = prio_wr_q;
    if (rd_load) begin
      prio_wr_d = 1'b1;
    end else if (wr_load) begin
      prio_wr_d = 1'b0;
    end
  end

  // The hash of each source runs beside the arbitration; the grant only selects.
  assign rd_routed = with_bank(rd_req_i, hash_mask_i);
  assign wr_routed = with_bank(wr_req_i, hash_mask_i);
  assign reg_in_wr = wr_load;
  assign reg_in = reg_in_wr ? wr_routed : rd_routed;

  // ---------------------------------------------------------------------------------------------
  // Request register: a spill register of two entries. Entry A drives req_o; entry B takes the
  // request that is loaded in a cycle in which A stays full, and A refills from B before a new
  // request is taken, so requests keep their order. The ready toward the sources is !b_full_q,
  // a flop. Each entry's payload is one clock-gated group: the grant, which depends on the AR
  // inputs through the read splitter, drives one gate enable per entry, not a multiplexer per
  // payload bit.
  // ---------------------------------------------------------------------------------------------
  logic a_full_d, a_full_q;  // output entry occupied
  logic b_full_d, b_full_q;  // skid entry occupied
  logic in_fire;  // a request enters the register
  logic a_free;  // entry A is empty or emptied in this cycle
  logic a_from_b;  // entry A takes entry B
  logic a_load;  // entry A takes a request
  logic b_load;  // entry B takes the input request
  // Entry: {write flag, header}
  logic [EntW-1:0] a_d;
  logic [EntW-1:0] a_q;
  logic [EntW-1:0] b_q;
  logic a_wr;
  axl_pkg::axl_req_cmd_t a_hdr;

  assign reg_ready = !b_full_q;
  assign in_fire = gnt_valid && !b_full_q;
  assign a_free = !a_full_q || req_ready_i;
  assign a_from_b = a_free && b_full_q;
  assign a_load = a_from_b || (a_free && in_fire);
  assign b_load = in_fire && !a_free;
  assign a_d = a_from_b ? b_q : {reg_in_wr, reg_in};

  always_comb begin : p_occupancy
    a_full_d = a_full_q;
    b_full_d = b_full_q;
    if (a_free) a_full_d = b_full_q || in_fire;
    if (a_from_b) begin
      b_full_d = 1'b0;
    end else if (b_load) begin
      b_full_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl
    if (!rst_ni) begin
      a_full_q  <= 1'b0;
      b_full_q  <= 1'b0;
      prio_wr_q <= 1'b0;
    end else begin
      a_full_q  <= a_full_d;
      b_full_q  <= b_full_d;
      prio_wr_q <= prio_wr_d;
    end
  end

  axl_cg_reg #(
      .Width(EntW)
  ) u_req_a (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(a_load),
      .d_i(a_d),
      .q_o(a_q)
  );

  axl_cg_reg #(
      .Width(EntW)
  ) u_req_b (
      .clk_i(clk_i),
      .test_mode_i(test_mode_i),
      .en_i(b_load),
      .d_i({reg_in_wr, reg_in}),
      .q_o(b_q)
  );

  // A read carries no payload (zero, as the sources set it).
  assign a_wr = a_q[EntW-1];
  assign a_hdr = axl_pkg::axl_req_cmd_t'(a_q[EntW-2:0]);
  assign req_valid_o = a_full_q;
  assign req_o = axl_pkg::req_join(a_hdr, a_wr ? wr_pay_i : '0);
  assign wr_pay_pop_o = a_full_q && a_wr && req_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_hash, OffW + BankSelW + HashMaskW <= AddrW,
                  "the hash window line[b+31:b] must lie inside the address")
  `AXL_ASSERT_NEVER(a_both_taken, rd_load && wr_load)
  `AXL_ASSERT_HANDSHAKE(a_req_hs, req_valid_o, req_ready_i, req_o)
  `AXL_ASSERT_NEVER(a_b_without_a, b_full_q && !a_full_q)
  `AXL_ASSERT(a_wr_hs, wr_valid_i && !wr_ready_o |=> wr_valid_i)
  `AXL_ASSERT(a_rd_hs, rd_valid_i && !rd_ready_o |=> rd_valid_i)
  `AXL_ASSERT(a_bank_chosen, req_valid_o |-> req_o.bank_valid)
  `AXL_ASSERT(a_bank_range, req_valid_o |-> 32'(req_o.bank) < Cfg.NumBanks)
  `AXL_ASSERT_KNOWN(a_known, {req_valid_o, rd_ready_o, wr_ready_o})
  /* verilator lint_on SYNCASYNCNET */

endmodule
