// Request crossbar: line requests from the front ends, the prefetcher and the maintenance engine
// to the banks, and bank responses back to the requester named in rsp.src.
//
// Request path: a port's request carries its bank (req.bank_valid, set by the front end); the
// prefetcher and the maintenance engine pass an input spill register that stores the fields they
// drive and the bank hash of the line. Each requester has a header buffer shared by its banks,
// an order queue and a write-data slot per bank (axl_xbar_voq), so requests waiting for a busy
// bank do not block its requests to other banks. Each bank has an axl_qos_wrr_arb over the
// requesters' heads (credits per round port_weight << AxQOS[3:2], base weight 1 for the
// auxiliary requesters, order within a round by AxQOS) and a request register of two requests,
// headers and data parts apart (axl_xbar_stage).
// Latency: one cycle from a port's request handshake to bank_req_valid_o (empty queues pass the
// request through), two for the prefetcher and the maintenance engine; one request per bank per
// cycle on every bank at once. Response path: per requester a round-robin arbiter over the banks
// whose response names it and a response register (without rdata and poison for the prefetcher
// and the maintenance engine); one cycle from the bank handshake to rsp_valid_o. Order: requests of
// one requester to one bank and responses of one bank to one requester keep their order.
// Handshakes: valid/ready; req_ready_o depends on flops and on the request's bank and operation
// (with one bank: on the bank's arbiter and request register, since no queue is built),
// bank_rsp_ready_o on the valids, flops and rsp_ready_i (held high by every requester).
`include "axl_assert.svh"

module axl_xbar #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned NumReq = Cfg.NumPorts + axl_pkg::NumAuxSrc,  // requesters
    localparam int unsigned NumBanks = Cfg.NumBanks  // banks
) (
    input  logic                             clk_i,             // clock
    input  logic                             rst_ni,            // asynchronous reset, low
    input  logic                             test_mode_i,       // scan test mode
    // Configuration: hash_mask and port_weight are used; the other fields are not
    /* verilator lint_off UNUSEDSIGNAL */
    input  axl_pkg::axl_csr_t                csr_i,             // register values
    /* verilator lint_on UNUSEDSIGNAL */
    // Requester side: ports 0 .. NumPorts-1, prefetcher NumPorts, maintenance NumPorts+1
    input  logic              [  NumReq-1:0] req_valid_i,       // head request valid
    output logic              [  NumReq-1:0] req_ready_o,       // head request accepted
    input  axl_pkg::axl_req_t [  NumReq-1:0] req_i,             // head request
    output logic              [  NumReq-1:0] rsp_valid_o,       // response valid
    input  logic              [  NumReq-1:0] rsp_ready_i,       // response taken
    output axl_pkg::axl_rsp_t [  NumReq-1:0] rsp_o,             // response
    // Bank side
    output logic              [NumBanks-1:0] bank_req_valid_o,  // request to bank valid
    input  logic              [NumBanks-1:0] bank_req_ready_i,  // bank takes the request
    output axl_pkg::axl_req_t [NumBanks-1:0] bank_req_o,        // request to bank
    input  logic              [NumBanks-1:0] bank_rsp_valid_i,  // bank response valid
    output logic              [NumBanks-1:0] bank_rsp_ready_o,  // bank response taken
    input  axl_pkg::axl_rsp_t [NumBanks-1:0] bank_rsp_i         // bank response
);

  import axl_pkg::*;

  localparam int unsigned BankSelW = cfg_bank_sel_w(Cfg);  // hashed bank-select bits
  localparam int unsigned BankIdxW = idx_w(NumBanks);  // bank index width, at least 1
  localparam int unsigned ReqIdxW = idx_w(NumReq);  // requester index width
  localparam int unsigned WeightW = 4;  // width of csr_i.port_weight entries
  localparam int unsigned RspW = $bits(axl_rsp_t);
  localparam int unsigned RspMetaW = $bits(axl_xbar_pkg::xbar_rsp_meta_t);
  localparam logic [WeightW-1:0] AuxWeight = 1;  // prefetcher and maintenance base credits
  localparam int unsigned QosClassW = 2;  // AxQOS[3:2]: credits per round = weight << class
  // Header buffer entries per requester, shared by its banks (built with more than one bank): a
  // port's lets one bank that cannot take requests hold up to PortBufDepth of its requests
  // before its requests to the other banks stop (doc/xbar.rst, "Queues per requester"); the
  // auxiliary requesters keep two entries per bank.
  localparam int unsigned PortBufDepth = 4 * NumBanks;
  localparam int unsigned AuxBufDepth = 2 * NumBanks;
  localparam logic [ReqIdxW-1:0] PfReqIdx = ReqIdxW'(Cfg.NumPorts);
  localparam logic [ReqIdxW-1:0] MaintReqIdx = ReqIdxW'(Cfg.NumPorts + 1);

  // Requester index of a source; valid only for a port below NumPorts, the prefetcher or the
  // maintenance engine.
  function automatic logic [ReqIdxW-1:0] src_req_idx(axl_src_e src);
    logic [ReqIdxW-1:0] idx;
    if (src == AXL_SRC_PF) begin
      idx = PfReqIdx;
    end else if (src == AXL_SRC_MAINT) begin
      idx = MaintReqIdx;
    end else begin
      idx = '0;
      idx[PortW-1:0] = src[PortW-1:0];
    end
    return idx;
  endfunction

  function automatic logic src_legal(axl_src_e src);
    return (src == AXL_SRC_PF) || (src == AXL_SRC_MAINT) || (32'(src) < Cfg.NumPorts);
  endfunction

  // Bank of a request: bank[i] = line[i] ^ ^(line[b+31:b] & hash_mask[i]) with
  // line = addr[AddrW-1:OffW] and b the bank-select width (one 32-bit AND and a five-level XOR
  // tree per bit), or the explicit bank when bank_valid is set. It reads only the address and
  // the bank fields of the request.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankIdxW-1:0] req_bank_of(axl_req_t req,
                                                      logic [1:0][HashMaskW-1:0] mask);
    logic [BankIdxW-1:0] bank;
    logic [   BankW-1:0] hashed;
    // BankIdxW equals BankSelW with two or four banks; one bank clears the result below.
    hashed = bank_hash(req.addr[AddrW-1:OffW], mask, BankSelW);
    bank   = hashed[BankIdxW-1:0];
    if (req.bank_valid) begin
      bank = req.bank[BankIdxW-1:0];
    end
    if (NumBanks == 1) begin
      bank = '0;
    end
    return bank;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Input side of each requester: header buffer, order queues, data slots (axl_xbar_voq)
  // ---------------------------------------------------------------------------------------------
  // A port's request register already holds its bank (req.bank_valid is set by the front end).
  // The prefetcher and the maintenance engine are not on the hit-latency path: their requests
  // take one more cycle through an input spill register that stores the hashed bank, so that
  // the hash never sits in front of the queues and their ready comes from a flop. That register
  // holds only the fields these requesters drive (xbar_aux_t); the header is completed with the
  // constant fields after it.
  localparam int unsigned AuxRecW = $bits(axl_xbar_pkg::xbar_aux_t);
  localparam int unsigned AuxW = AuxRecW + BankIdxW;  // input register payload: fields, bank

  logic [NumReq-1:0] in_valid;  // request at the queues
  logic [NumReq-1:0] in_ready;
  axl_pkg::axl_req_cmd_t [NumReq-1:0] in_hdr;
  axl_pkg::axl_req_data_t [Cfg.NumPorts-1:0] in_data;  // data part of the ports' requests
  logic [NumReq-1:0][BankIdxW-1:0] in_bank;  // its bank
  logic [NumReq-1:0][NumBanks-1:0] voq_valid;  // head of queue (r, k)
  logic [NumReq-1:0][NumBanks-1:0] voq_ready;  // taken by bank k
  axl_pkg::axl_req_cmd_t [NumReq-1:0][NumBanks-1:0] voq_hdr;
  axl_pkg::axl_req_data_t [Cfg.NumPorts-1:0][NumBanks-1:0] voq_data;

  for (genvar r = 0; r < NumReq; r++) begin : gen_in
    if (r < Cfg.NumPorts) begin : gen_port
      assign in_valid[r]    = req_valid_i[r];
      assign req_ready_o[r] = in_ready[r];
      assign in_hdr[r]      = axl_pkg::req_cmd(req_i[r]);
      assign in_data[r]     = axl_pkg::req_data(req_i[r]);
      if (NumBanks == 1) begin : gen_one_bank
        assign in_bank[r] = '0;
      end else begin : gen_banks
        assign in_bank[r] = req_i[r].bank[BankIdxW-1:0];
      end

      axl_xbar_voq #(
          .NumBanks(NumBanks),
          .BufDepth(PortBufDepth),
          .HasData (1'b1)
      ) u_voq (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .rst_ni     (rst_ni),
          .in_valid_i (in_valid[r]),
          .in_ready_o (in_ready[r]),
          .in_hdr_i   (in_hdr[r]),
          .in_data_i  (in_data[r]),
          .in_bank_i  (in_bank[r]),
          .out_valid_o(voq_valid[r]),
          .out_ready_i(voq_ready[r]),
          .out_hdr_o  (voq_hdr[r]),
          .out_data_o (voq_data[r])
      );
    end else begin : gen_aux
      localparam axl_src_e AuxSrc = (r == Cfg.NumPorts) ? AXL_SRC_PF : AXL_SRC_MAINT;
      logic [AuxW-1:0] aux_in;
      logic [AuxW-1:0] aux_out;
      // The auxiliary requesters send no data: the data port of their queues is not read, and
      // their queues' data output is zero.
      /* verilator lint_off UNUSEDSIGNAL */
      axl_pkg::axl_req_data_t [NumBanks-1:0] aux_voq_data;
      /* verilator lint_on UNUSEDSIGNAL */
      assign aux_in = {req_bank_of(req_i[r], csr_i.hash_mask), axl_xbar_pkg::split_aux(req_i[r])};
      axl_spill_reg #(
          .Width(AuxW)
      ) u_aux_stage (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .rst_ni     (rst_ni),
          .in_valid_i (req_valid_i[r]),
          .in_ready_o (req_ready_o[r]),
          .in_data_i  (aux_in),
          .out_valid_o(in_valid[r]),
          .out_ready_i(in_ready[r]),
          .out_data_o (aux_out)
      );
      assign in_hdr[r] = axl_xbar_pkg::join_aux(
          axl_xbar_pkg::xbar_aux_t'(aux_out[AuxW-BankIdxW-1:0]), AuxSrc
      );
      assign in_bank[r] = aux_out[AuxW-1-:BankIdxW];

      axl_xbar_voq #(
          .NumBanks(NumBanks),
          .BufDepth(AuxBufDepth),
          .HasData (1'b0),
          .AuxSrc  (AuxSrc)
      ) u_voq (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .rst_ni     (rst_ni),
          .in_valid_i (in_valid[r]),
          .in_ready_o (in_ready[r]),
          .in_hdr_i   (in_hdr[r]),
          .in_data_i  ('0),
          .in_bank_i  (in_bank[r]),
          .out_valid_o(voq_valid[r]),
          .out_ready_i(voq_ready[r]),
          .out_hdr_o  (voq_hdr[r]),
          .out_data_o (aux_voq_data)
      );
    end
  end

  // Arbiter weights shared by every bank.
  logic [NumReq-1:0][WeightW-1:0] req_weight;

  for (genvar r = 0; r < NumReq; r++) begin : gen_req_attr
    if (r < Cfg.NumPorts) begin : gen_port
      assign req_weight[r] = csr_i.port_weight[r];
    end else begin : gen_aux
      assign req_weight[r] = AuxWeight;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request path: per bank arbiter and request register
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0][NumReq-1:0] bank_req;  // requesters with a head for the bank
  logic [NumBanks-1:0][NumReq-1:0] bank_gnt;  // arbiter grants
  logic [NumBanks-1:0][NumReq-1:0] bank_take;  // grants that transfer in this cycle
  logic [NumBanks-1:0]             bank_gnt_valid;
  logic [NumBanks-1:0]             stage_ready;  // request register of the bank has room

  for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
    logic [NumReq-1:0][QosW-1:0] head_qos;  // QoS of each requester's head for this bank
    axl_pkg::axl_req_cmd_t [NumReq-1:0] head_hdr;  // each requester's head for this bank
    axl_pkg::axl_req_data_t [Cfg.NumPorts-1:0] head_data;  // each port's data for this bank
    logic [ReqIdxW-1:0] gnt_idx;  // index of the granted requester, for the checks only

    for (genvar r = 0; r < NumReq; r++) begin : gen_req
      assign bank_req[k][r]  = voq_valid[r][k];
      assign head_qos[r]     = voq_hdr[r][k].qos;
      assign head_hdr[r]     = voq_hdr[r][k];
      assign voq_ready[r][k] = bank_take[k][r];
    end

    for (genvar r = 0; r < Cfg.NumPorts; r++) begin : gen_port
      assign head_data[r] = voq_data[r][k];
    end

    axl_qos_wrr_arb #(
        .N      (NumReq),
        .WeightW(WeightW),
        .QosW   (QosW),
        .ClassW (QosClassW)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_req[k]),
        .qos_i      (head_qos),
        .weight_i   (req_weight),
        .advance_i  (bank_gnt_valid[k] && stage_ready[k]),
        .gnt_o      (bank_gnt[k]),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(bank_gnt_valid[k])
    );

    assign bank_take[k] = stage_ready[k] ? bank_gnt[k] : '0;

`ifndef AXL_ASSERT_OFF
    // The payload is selected by the one-hot grant; the index must name the same requester.
    /* verilator lint_off SYNCASYNCNET */
    `AXL_ASSERT(a_gnt_idx, bank_gnt_valid[k] |-> bank_gnt[k][gnt_idx])
    /* verilator lint_on SYNCASYNCNET */
`endif

    axl_xbar_stage #(
        .NumReq  (NumReq),
        .NumPorts(Cfg.NumPorts)
    ) u_req_stage (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .rst_ni     (rst_ni),
        .in_valid_i (bank_gnt_valid[k]),
        .in_ready_o (stage_ready[k]),
        .in_gnt_i   (bank_gnt[k]),
        .in_hdr_i   (head_hdr),
        .in_data_i  (head_data),
        .out_valid_o(bank_req_valid_o[k]),
        .out_ready_i(bank_req_ready_i[k]),
        .out_req_o  (bank_req_o[k])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Response path: per requester arbiter and response register
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0][  NumReq-1:0] rsp_dest;  // bank k holds a response for requester r
  logic [  NumReq-1:0][NumBanks-1:0] rsp_req;  // the same, per requester
  logic [  NumReq-1:0][NumBanks-1:0] rsp_gnt;  // arbiter grants
  logic [  NumReq-1:0][NumBanks-1:0] rsp_take;  // grants that transfer in this cycle
  logic [  NumReq-1:0]               rsp_gnt_valid;
  logic [  NumReq-1:0]               rsp_stage_ready;

  for (genvar k = 0; k < NumBanks; k++) begin : gen_rsp_dest
    logic               legal;
    logic [ReqIdxW-1:0] dest_idx;
    assign legal = src_legal(bank_rsp_i[k].src);
    assign dest_idx = src_req_idx(bank_rsp_i[k].src);
    for (genvar r = 0; r < NumReq; r++) begin : gen_req
      assign rsp_dest[k][r] = bank_rsp_valid_i[k] && legal && (dest_idx == ReqIdxW'(unsigned'(r)));
      assign rsp_req[r][k]  = rsp_dest[k][r];
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : gen_requester
    logic [BankIdxW-1:0] gnt_idx;

    axl_rr_arb #(
        .N(NumBanks)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rsp_req[r]),
        .advance_i  (rsp_gnt_valid[r] && rsp_stage_ready[r]),
        .gnt_o      (rsp_gnt[r]),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(rsp_gnt_valid[r])
    );

    assign rsp_take[r] = rsp_stage_ready[r] ? rsp_gnt[r] : '0;

    // A plain response register: every requester takes each response in the cycle it is
    // valid (the front ends, the prefetcher and the maintenance engine hold rsp_ready_o high),
    // so a skid entry would never be used. The register loads when it is empty or emptied in
    // this cycle. A port reads the line; the prefetcher and the maintenance engine read no
    // response data, so their registers hold every field but rdata and poison, which they
    // drive zero.
    logic rsp_valid_q;
    logic rsp_load;

    assign rsp_stage_ready[r] = !rsp_valid_q || rsp_ready_i[r];
    assign rsp_load = rsp_gnt_valid[r] && rsp_stage_ready[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_rsp_valid
      if (!rst_ni) begin
        rsp_valid_q <= 1'b0;
      end else if (rsp_stage_ready[r]) begin
        rsp_valid_q <= rsp_gnt_valid[r];
      end
    end

    assign rsp_valid_o[r] = rsp_valid_q;

    if (r < Cfg.NumPorts) begin : gen_port_rsp
      axl_cg_reg #(
          .Width(RspW)
      ) u_rsp_stage (
          .clk_i(clk_i),
          .test_mode_i(test_mode_i),
          .en_i(rsp_load),
          .d_i(bank_rsp_i[gnt_idx]),
          .q_o(rsp_o[r])
      );
    end else begin : gen_aux_rsp
      axl_xbar_pkg::xbar_rsp_meta_t rsp_meta;
      axl_cg_reg #(
          .Width(RspMetaW)
      ) u_rsp_stage (
          .clk_i(clk_i),
          .test_mode_i(test_mode_i),
          .en_i(rsp_load),
          .d_i(axl_xbar_pkg::split_rsp_meta(bank_rsp_i[gnt_idx])),
          .q_o(rsp_meta)
      );
      assign rsp_o[r] = axl_xbar_pkg::join_rsp_meta(rsp_meta);
    end
  end

  // A response names one requester, so at most one requester takes it.
  always_comb begin
    bank_rsp_ready_o = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      bank_rsp_ready_o = bank_rsp_ready_o | rsp_take[r];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The assertion macros sample the asynchronous reset synchronously in "disable iff".
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, cfg_legal(Cfg), "Cfg is not a legal configuration")
  `AXL_ELAB_CHECK(gen_chk_banks, NumBanks <= MaxBanks, "at most MaxBanks banks")
  `AXL_ELAB_CHECK(gen_chk_ports, Cfg.NumPorts <= MaxPorts, "at most MaxPorts ports")
  `AXL_ELAB_CHECK(gen_chk_hash, OffW + BankSelW + HashMaskW <= AddrW,
                  "the hash window line[b+31:b] must lie inside the address")

`ifndef AXL_ASSERT_OFF
  for (genvar r = 0; r < NumReq; r++) begin : gen_chk_req
    // The source field of a request names its requester, so that the response routes back.
    `AXL_ASSERT(a_req_src,
                req_valid_i[r] |-> src_legal(
                    req_i[r].src
                ) && (src_req_idx(
                    req_i[r].src
                ) == ReqIdxW'(unsigned'(r))))
    `AXL_ASSERT(a_req_bank_range,
                req_valid_i[r] && req_i[r].bank_valid |-> 32'(req_i[r].bank) < NumBanks)
    if (r < Cfg.NumPorts) begin : gen_chk_port
      axl_req_t req_hashed;  // the port's request as if its bank were not chosen
      logic     cacheable;  // an operation on a hashed line (not a scratchpad access)
      always_comb begin
        req_hashed = req_i[r];
        req_hashed.bank_valid = 1'b0;
      end
      assign cacheable = (req_i[r].op == AXL_OP_READ) || (req_i[r].op == AXL_OP_WRITE) ||
          (req_i[r].op == AXL_OP_ATOMIC);
      // A port routes every request explicitly, with the bank hash for a cacheable line.
      `AXL_ASSERT(a_port_bank_valid, req_valid_i[r] |-> req_i[r].bank_valid)
      `AXL_ASSERT(
          a_port_bank_hash,
          req_valid_i[r] && cacheable |-> req_bank_of(req_hashed, csr_i.hash_mask) == in_bank[r])
    end else begin : gen_chk_aux
      axl_req_t req_rebuilt;  // the request as the crossbar rebuilds it from its input register
      assign req_rebuilt = axl_pkg::req_join(
          axl_xbar_pkg::join_aux(axl_xbar_pkg::split_aux(req_i[r]), req_i[r].src), '0
      );
      // An auxiliary request drives only the fields of its input register; the rest are the
      // constants the crossbar puts back.
      `AXL_ASSERT(a_aux_fields, req_valid_i[r] |-> (req_rebuilt == req_i[r]))
    end
    `AXL_ASSERT_HANDSHAKE(a_req_stable, req_valid_i[r], req_ready_o[r], req_i[r])
    `AXL_ASSERT_NEVER(a_req_take_no_head, |(voq_ready[r] & ~voq_valid[r]))
    `AXL_ASSERT_ONEHOT0(a_rsp_gnt_onehot, rsp_gnt[r])
    `AXL_ASSERT_NEVER(a_rsp_gnt_no_req, |(rsp_gnt[r] & ~rsp_req[r]))
    `AXL_ASSERT_HANDSHAKE(a_rsp_stable, rsp_valid_o[r], rsp_ready_i[r], rsp_o[r])
  end

  for (genvar k = 0; k < NumBanks; k++) begin : gen_chk_bank
    logic [NumReq-1:0] rsp_taken_by;  // rsp_take, per bank
    for (genvar r = 0; r < NumReq; r++) begin : gen_req
      assign rsp_taken_by[r] = rsp_take[r][k];
    end
    `AXL_ASSERT_ONEHOT0(a_req_gnt_onehot, bank_gnt[k])
    `AXL_ASSERT_NEVER(a_req_gnt_no_req, |(bank_gnt[k] & ~bank_req[k]))
    `AXL_ASSERT(a_req_gnt_valid, bank_gnt_valid[k] == |bank_req[k])
    `AXL_ASSERT_HANDSHAKE(a_bank_req_stable, bank_req_valid_o[k], bank_req_ready_i[k],
                          bank_req_o[k])
    // Every bank response is routed to exactly one requester.
    `AXL_ASSERT(a_rsp_one_dest, bank_rsp_valid_i[k] |-> $onehot(rsp_dest[k]))
    `AXL_ASSERT_ONEHOT0(a_rsp_one_taker, rsp_taken_by)
    `AXL_ASSERT(a_rsp_ready_valid, bank_rsp_ready_o[k] |-> bank_rsp_valid_i[k])
    `AXL_ASSERT_HANDSHAKE(a_bank_rsp_stable, bank_rsp_valid_i[k], bank_rsp_ready_o[k],
                          bank_rsp_i[k])
  end

  `AXL_ASSERT_KNOWN(a_known_ctrl, {req_ready_o, rsp_valid_o, bank_req_valid_o, bank_rsp_ready_o})
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
