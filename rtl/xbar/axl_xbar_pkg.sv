// Request crossbar: the request record split into a header, queued for every request, and a
// data part (write data, strobes, atomic compare value), stored only for the operations that
// carry data; the narrow request and response records of the auxiliary requesters.
// A request of any other operation reaches its bank with the data part zero; the requesters
// drive it zero for those operations (front end) or never issue data operations (prefetcher,
// maintenance engine). join_req(split_hdr(r), split_data(r)) == r for every request whose
// operation carries data; join_aux(split_aux(r), r.src) == split_hdr(r) for every request of an
// auxiliary requester. Shared by the crossbar's modules only.
package axl_xbar_pkg;

  // Every field of axl_pkg::axl_req_t except wdata, wstrb and amo_cmp, in the record's order.
  typedef struct packed {
    axl_pkg::axl_op_e                 op;
    logic [axl_pkg::AddrW-1:0]        addr;
    axl_pkg::axl_src_e                src;
    logic [axl_pkg::ReqTagW-1:0]      tag;
    logic [axl_pkg::PartW-1:0]        part;
    axl_pkg::axl_pf_hint_e            pf_hint;
    logic [axl_pkg::QosW-1:0]         qos;
    logic                             alloc;
    logic                             setway;
    logic                             part_match;
    logic                             range_match;
    logic                             bank_valid;
    logic [axl_pkg::BankW-1:0]        bank;
    logic [axl_pkg::WayW-1:0]         way;
    axl_pkg::axl_amo_op_e             amo_op;
    logic [1:0]                       amo_size;
    logic                             amo_ret;
    logic                             amo_be;
    logic                             excl;
    logic [axl_pkg::ExclSlotW-1:0]    excl_slot;
    logic [2:0]                       prot;
    logic [axl_pkg::WordsPerLine-1:0] need_words;
  } xbar_hdr_t;

  typedef struct packed {
    logic [axl_pkg::LineBits-1:0]  wdata;
    logic [axl_pkg::LineBytes-1:0] wstrb;
    logic [63:0]                   amo_cmp;
  } xbar_data_t;

  // Operations whose request carries the data part.
  function automatic logic op_has_data(axl_pkg::axl_op_e op);
    return (op == axl_pkg::AXL_OP_WRITE) || (op == axl_pkg::AXL_OP_ATOMIC) ||
        (op == axl_pkg::AXL_OP_SPM_WRITE);
  endfunction

  // The split functions read only their part of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xbar_hdr_t split_hdr(axl_pkg::axl_req_t r);
    xbar_hdr_t h;
    h.op          = r.op;
    h.addr        = r.addr;
    h.src         = r.src;
    h.tag         = r.tag;
    h.part        = r.part;
    h.pf_hint     = r.pf_hint;
    h.qos         = r.qos;
    h.alloc       = r.alloc;
    h.setway      = r.setway;
    h.part_match  = r.part_match;
    h.range_match = r.range_match;
    h.bank_valid  = r.bank_valid;
    h.bank        = r.bank;
    h.way         = r.way;
    h.amo_op      = r.amo_op;
    h.amo_size    = r.amo_size;
    h.amo_ret     = r.amo_ret;
    h.amo_be      = r.amo_be;
    h.excl        = r.excl;
    h.excl_slot   = r.excl_slot;
    h.prot        = r.prot;
    h.need_words  = r.need_words;
    return h;
  endfunction

  function automatic xbar_data_t split_data(axl_pkg::axl_req_t r);
    xbar_data_t d;
    d.wdata   = r.wdata;
    d.wstrb   = r.wstrb;
    d.amo_cmp = r.amo_cmp;
    return d;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic axl_pkg::axl_req_t join_req(xbar_hdr_t h, xbar_data_t d);
    axl_pkg::axl_req_t r;
    r.op          = h.op;
    r.addr        = h.addr;
    r.src         = h.src;
    r.tag         = h.tag;
    r.part        = h.part;
    r.pf_hint     = h.pf_hint;
    r.qos         = h.qos;
    r.alloc       = h.alloc;
    r.setway      = h.setway;
    r.part_match  = h.part_match;
    r.range_match = h.range_match;
    r.bank_valid  = h.bank_valid;
    r.bank        = h.bank;
    r.way         = h.way;
    r.wdata       = d.wdata;
    r.wstrb       = d.wstrb;
    r.amo_op      = h.amo_op;
    r.amo_size    = h.amo_size;
    r.amo_ret     = h.amo_ret;
    r.amo_cmp     = d.amo_cmp;
    r.amo_be      = h.amo_be;
    r.excl        = h.excl;
    r.excl_slot   = h.excl_slot;
    r.prot        = h.prot;
    r.need_words  = h.need_words;
    return r;
  endfunction

  // Request of an auxiliary requester (prefetcher, maintenance engine) in the crossbar's input
  // register: the fields either of them drives. Every other field of its request is constant: the
  // source is the requester's own, the byte offset of the address and every remaining field are
  // zero (doc/xbar.rst, "Connection rules"; assertion a_aux_fields).
  typedef struct packed {
    axl_pkg::axl_op_e              op;
    logic [axl_pkg::LineAddrW-1:0] line;         // addr[AddrW-1:OffW]
    logic [axl_pkg::ReqTagW-1:0]   tag;
    logic [axl_pkg::PartW-1:0]     part;
    axl_pkg::axl_pf_hint_e         pf_hint;
    logic                          alloc;
    logic                          setway;
    logic                          part_match;
    logic                          range_match;
    logic                          bank_valid;
    logic [axl_pkg::BankW-1:0]     bank;
    logic [axl_pkg::WayW-1:0]      way;
  } xbar_aux_t;

  // Response fields that an auxiliary requester reads: every field but rdata and poison.
  typedef struct packed {
    axl_pkg::axl_src_e           src;
    logic [axl_pkg::ReqTagW-1:0] tag;
    axl_pkg::axl_op_e            op;
    axl_pkg::axl_resp_e          resp;
    logic                        exokay;
    logic                        pf_drop;
  } xbar_rsp_meta_t;

  // The narrowing functions read only the fields they keep.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xbar_aux_t split_aux(axl_pkg::axl_req_t r);
    xbar_aux_t a;
    a.op          = r.op;
    a.line        = r.addr[axl_pkg::AddrW-1:axl_pkg::OffW];
    a.tag         = r.tag;
    a.part        = r.part;
    a.pf_hint     = r.pf_hint;
    a.alloc       = r.alloc;
    a.setway      = r.setway;
    a.part_match  = r.part_match;
    a.range_match = r.range_match;
    a.bank_valid  = r.bank_valid;
    a.bank        = r.bank;
    a.way         = r.way;
    return a;
  endfunction

  function automatic xbar_rsp_meta_t split_rsp_meta(axl_pkg::axl_rsp_t r);
    xbar_rsp_meta_t m;
    m.src     = r.src;
    m.tag     = r.tag;
    m.op      = r.op;
    m.resp    = r.resp;
    m.exokay  = r.exokay;
    m.pf_drop = r.pf_drop;
    return m;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The header of an auxiliary request of source src, its constant fields filled in.
  function automatic xbar_hdr_t join_aux(xbar_aux_t a, axl_pkg::axl_src_e src);
    xbar_hdr_t h;
    h             = '0;
    h.op          = a.op;
    h.addr        = {a.line, axl_pkg::OffW'(0)};
    h.src         = src;
    h.tag         = a.tag;
    h.part        = a.part;
    h.pf_hint     = a.pf_hint;
    h.alloc       = a.alloc;
    h.setway      = a.setway;
    h.part_match  = a.part_match;
    h.range_match = a.range_match;
    h.bank_valid  = a.bank_valid;
    h.bank        = a.bank;
    h.way         = a.way;
    return h;
  endfunction

  // A response without line data: rdata and poison zero.
  function automatic axl_pkg::axl_rsp_t join_rsp_meta(xbar_rsp_meta_t m);
    axl_pkg::axl_rsp_t r;
    r         = '0;
    r.src     = m.src;
    r.tag     = m.tag;
    r.op      = m.op;
    r.resp    = m.resp;
    r.exokay  = m.exokay;
    r.pf_drop = m.pf_drop;
    return r;
  endfunction

  // The fields of xbar_aux_t taken from a header (the inverse of join_aux for an auxiliary
  // requester's header).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xbar_aux_t hdr_to_aux(xbar_hdr_t h);
    xbar_aux_t a;
    a.op          = h.op;
    a.line        = h.addr[axl_pkg::AddrW-1:axl_pkg::OffW];
    a.tag         = h.tag;
    a.part        = h.part;
    a.pf_hint     = h.pf_hint;
    a.alloc       = h.alloc;
    a.setway      = h.setway;
    a.part_match  = h.part_match;
    a.range_match = h.range_match;
    a.bank_valid  = h.bank_valid;
    a.bank        = h.bank;
    a.way         = h.way;
    return a;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
