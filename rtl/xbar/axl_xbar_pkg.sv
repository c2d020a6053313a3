// Request crossbar: the narrow request and response records of the auxiliary requesters.
// The crossbar holds a request as its command (axl_pkg::axl_req_cmd_t, the header), queued for
// every request, and its data part (axl_pkg::axl_req_data_t), stored only for the operations
// that carry data. A request of any other operation reaches its bank with the data part zero;
// the requesters drive it zero for those operations (front end) or never issue data operations
// (prefetcher, maintenance engine). join_aux(split_aux(r), r.src) == axl_pkg::req_cmd(r) for
// every request of an auxiliary requester. Shared by the crossbar's modules only.
package axl_xbar_pkg;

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
  function automatic axl_pkg::axl_req_cmd_t join_aux(xbar_aux_t a, axl_pkg::axl_src_e src);
    axl_pkg::axl_req_cmd_t h;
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
  function automatic xbar_aux_t hdr_to_aux(axl_pkg::axl_req_cmd_t h);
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
