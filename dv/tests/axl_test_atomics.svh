// atomics: every AMBA 5 atomic kind and arithmetic operation at every operand size the cache
// accepts, with plain traffic from the other ports on the same lines; the atomics the cache
// must refuse; and concurrent atomics from every port to one location.
//
// Phase 1 (directed): each port runs its own sequence of atomics, one at a time, on its own
// lines: Store and Load of the eight operations at 1, 2, 4 and 8 bytes, Swap at 1 to 8 bytes,
// Compare at every outbound size up to the port width (compare value equal and not equal,
// address at the start and at the midpoint of the outbound window), and Store and Load of the
// eight operations at every size in big-endian order (AWATOP[3]). Operands sit in the first 16
// bytes of each line; at the same time every port sends plain writes to the other 48 bytes of those
// lines and whole-line reads. The test keeps its own value of every operand location from the
// reference model's atomic rules (axl_ref_amo) and checks each returned old value and, at the end,
// the final values exactly; the scoreboard checks every plain read of the lines.
// Phase 2 (refused): two beats, AWLOCK,
// FIXED burst, operand over 8 bytes, Compare of one byte, misaligned address, and the
// scratchpad window: SLVERR on B and on every R beat, memory unchanged.
// Phase 3 (concurrent): every port sends AtomicLoad-ADD and AtomicSwap to one location with up
// to eight IDs in flight; the old values must form one serial order in which each port's
// atomics keep their AW order (requests of one port to one line are performed in order), and
// the final value must be that order's last.
class axl_test_atomics extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0300_0000;  // byte address 0xc0_0000_0000
  localparam int LinesPerPort = 16;
  localparam int ConcurrentPerPort = 24;

  bit [7:0] shadow[bit [39:0]];  // operand bytes as the test expects them
  bit traffic_on;
  int n_checked;

  function new(axl_env_cfg cfg);
    super.new("atomics", cfg);
    n_checked = 0;
  endfunction

  virtual function void configure();
    cfg.min_reads = 100;
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  function bit [63:0] shadow_get(bit [39:0] a, int unsigned n);
    bit [63:0] v;
    v = '0;
    for (int unsigned i = 0; i < n; i++) begin
      if (!shadow.exists(a + 40'(i))) shadow[a+40'(i)] = axl_dv_init_byte(a + 40'(i));
      v[8*i+:8] = shadow[a+40'(i)];
    end
    return v;
  endfunction

  function void shadow_set(bit [39:0] a, int unsigned n, bit [63:0] v);
    for (int unsigned i = 0; i < n; i++) shadow[a+40'(i)] = v[8*i+:8];
  endfunction

  function bit [33:0] port_line(int p, int k);
    return Base + 34'(p * LinesPerPort) + 34'(k % LinesPerPort);
  endfunction

  // A random operand that often has the sign bit set, so that signed and unsigned min and max
  // differ.
  function bit [63:0] rand_opnd(int unsigned n);
    bit [63:0] v;
    v = {$urandom(), $urandom()};
    if (axl_dv_chance(50)) v[8*n-1] = ~v[8*n-1];
    return v & axl_ref_amo::size_mask(n);
  endfunction

  virtual task body();
    apb_start();
    // Lines start with their initial memory content; read them once so that they are cached.
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int k = 0; k < LinesPerPort; k++) submit(gen.line_read(p, port_line(p, k), 6'(k)));
    end
    env.wait_quiet();
    traffic_on = 1'b1;
    fork
      plain_traffic();
    join_none
    fork
      begin
        for (int p = 0; p < int'(cfg.num_ports); p++) begin
          automatic int pp = p;
          fork
            directed(pp);
          join_none
        end
        wait fork;
      end
    join
    traffic_on = 1'b0;
    env.wait_quiet();
    final_check();
    concurrent();
    compare_midpoint();
    refused();
    if (n_checked < 100) fail($sformatf("only %0d atomics checked", n_checked));
  endtask

  // Plain writes to bytes 16..63 and whole-line reads of the atomic lines, from every port.
  task plain_traffic();
    axl_axi_txn t;
    bit [33:0] l;
    bit [2:0] size;
    int off;
    int p;
    while (traffic_on) begin
      p = $urandom_range(cfg.num_ports - 1, 0);
      l = port_line($urandom_range(cfg.num_ports - 1, 0), $urandom_range(LinesPerPort - 1, 0));
      if (env.drv[p].pending() < 2) begin
        if (axl_dv_chance(50)) begin
          submit(gen.line_read(p, l, 6'(40 + $urandom_range(7, 0))));
        end else begin
          size = 3'($urandom_range(int'(cfg.port_size()), 0));
          off  = 16 + ($urandom_range(47, 0) & ~((1 << size) - 1));
          if (off + (1 << size) > 64) off = 64 - (1 << size);
          t = gen.make(
              AXL_TXN_WRITE,
              p,
              {
                l, 6'(off)
              },
              0,
              size,
              axl_pkg::AXL_BURST_INCR,
              6'(48 + $urandom_range(
                  7, 0))
          );
          t.fill_payload(axl_dv_chance(30) ? AXL_STRB_RANDOM : AXL_STRB_FULL);
          submit(t);
        end
      end
      ctrl.wait_cycles($urandom_range(6, 1));
    end
  endtask

  // Issues one atomic, waits for it and checks its old value against the shadow.
  task one_atomic(int p, bit [5:0] atop, bit [39:0] addr, bit [2:0] size, bit [63:0] opnd,
                  bit [63:0] cmp, bit [5:0] id);
    axl_axi_txn t;
    int unsigned n;
    bit [63:0] old;
    bit [63:0] got;
    n   = axl_ref_amo::operand_bytes(atop, size);
    old = shadow_get(addr, n);
    t   = atomic(p, atop, addr, size, opnd, cmp, id);
    // A Compare whose address is the midpoint of its outbound window is a WRAP burst (AMBA).
    if (axl_ref_amo::is_compare(atop) && (addr & 40'((1 << size) - 1)) != 0) begin
      t.burst = axl_pkg::AXL_BURST_WRAP;
    end
    do_txn(t);
    n_checked++;
    if (t.bresp != axl_pkg::AXL_RESP_OKAY) begin
      fail($sformatf(
           "%s %s at %h size %0d: BRESP %0d", name, axl_ref_amo::name(atop), addr, size, t.bresp));
      return;
    end
    if (axl_ref_amo::has_rdata(atop)) begin
      got = atomic_old(t);
      if (t.rresp[0] != axl_pkg::AXL_RESP_OKAY || got != old) begin
        fail($sformatf(
             "%s at %h (%0d bytes, port %0d): returned %h resp %0d, expected old %h",
             axl_ref_amo::name(
                 atop
             ),
             addr,
             n,
             p,
             got,
             t.rresp[0],
             old
             ));
      end
    end
    shadow_set(addr, n, axl_ref_amo::apply(atop, n, old, opnd, cmp));
  endtask

  task directed(int p);
    int k;
    bit [39:0] a;
    bit [63:0] old;
    bit [63:0] cmp;
    bit [2:0] max_cmp;
    k = 0;
    max_cmp = (cfg.port_size() < 3'd4) ? cfg.port_size() : 3'd4;
    // Store and Load of every operation and size, little-endian.
    for (int kind = 1; kind <= 2; kind++) begin
      for (int op = 0; op < 8; op++) begin
        for (int sz = 0; sz <= 3; sz++) begin
          a = {port_line(p, k), 6'(($urandom_range(15, 0)) & ~((1 << sz) - 1))};
          one_atomic(p, {2'(kind), 1'b0, 3'(op)}, a, 3'(sz), rand_opnd(1 << sz), '0,
                     6'(p * 8 + (k % 8)));
          k++;
        end
      end
    end
    // Store and Load of every operation and size, big-endian (AWATOP[3]): the front end and
    // the atomic unit perform them (front end, "Decode of the AW"); the expected values are the
    // model's big-endian arithmetic.
    for (int kind = 1; kind <= 2; kind++) begin
      for (int op = 0; op < 8; op++) begin
        for (int sz = 0; sz <= 3; sz++) begin
          a = {port_line(p, k), 6'(($urandom_range(15, 0)) & ~((1 << sz) - 1))};
          one_atomic(p, {2'(kind), 1'b1, 3'(op)}, a, 3'(sz), rand_opnd(1 << sz), '0,
                     6'(p * 8 + (k % 8)));
          k++;
        end
      end
    end
    // Swap of every size.
    for (int sz = 0; sz <= 3; sz++) begin
      a = {port_line(p, k), 6'(($urandom_range(15, 0)) & ~((1 << sz) - 1))};
      one_atomic(p, axl_ref_amo::AtopSwap, a, 3'(sz), rand_opnd(1 << sz), '0, 6'(p * 8 + 1));
      k++;
    end
    // Compare of every outbound size, equal and unequal compare value, address at the start of
    // the outbound window (the midpoint, a WRAP burst, is in compare_midpoint).
    for (int sz = 1; sz <= int'(max_cmp); sz++) begin
      for (int c = 0; c < 2; c++) begin
        a   = {port_line(p, k), 6'(($urandom_range(15, 0)) & ~((1 << sz) - 1))};
        old = shadow_get(a, 1 << (sz - 1));
        cmp = (c % 2 == 0) ? old : old ^ 64'h1;
        one_atomic(p, axl_ref_amo::AtopCompare, a, 3'(sz), rand_opnd(1 << (sz - 1)), cmp,
                   6'(p * 8 + 2));
        k++;
      end
    end
    // Random mix on the same locations, so that atomics meet the results of earlier ones.
    for (int i = 0; i < 48; i++) begin
      int sz;
      bit [5:0] atop;
      case ($urandom_range(
          3, 0
      ))
        0: atop = {2'b01, 1'($urandom_range(1, 0)), 3'($urandom_range(7, 0))};
        1: atop = {2'b10, 1'($urandom_range(1, 0)), 3'($urandom_range(7, 0))};
        2: atop = axl_ref_amo::AtopSwap;
        default: atop = {2'b10, 1'b0, 3'd0};
      endcase
      sz = $urandom_range(3, 0);
      a  = {port_line(p, $urandom_range(3, 0)), 6'(8 & ~((1 << sz) - 1))};
      one_atomic(p, atop, a, 3'(sz), rand_opnd(1 << sz), '0, 6'(p * 8 + 3));
    end
  endtask

  // Final values of every operand location: exact, from a read of each line.
  task final_check();
    axl_axi_txn q[$];
    bit [39:0] a;
    bit [7:0] v;
    int unsigned lane;
    int beat;
    logic [127:0] d;
    int bad;
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int k = 0; k < LinesPerPort; k++) begin
        q.push_back(gen.line_read(p, port_line(p, k), 6'(k)));
        submit(q[$]);
      end
    end
    wait_all(q);
    bad = 0;
    foreach (q[i]) begin
      for (int b = 0; b < 16; b++) begin
        a = q[i].addr + 40'(b);
        if (!shadow.exists(a)) continue;
        lane = b % int'(cfg.port_bytes());
        beat = b / int'(cfg.port_bytes());
        d = q[i].rdata[beat];
        v = d[8*lane+:8];
        if (v != shadow[a]) begin
          bad++;
          if (bad <= 8) fail($sformatf("final value of %h: %h, expected %h", a, v, shadow[a]));
        end
      end
    end
  endtask

  // AtomicCompare with its address at the midpoint of the outbound window, a single-beat WRAP
  // burst as AMBA requires. The protocol checker's WRAP-length rule does not exempt it, so its
  // request rules are switched off from here on (the refused atomics that follow need that
  // anyway); its response rules stay on.
  task compare_midpoint();
    bit [39:0] a;
    bit [63:0] old;
    bit [63:0] cmp;
    bit [ 2:0] max_cmp;
    ctrl.chk_req_rules_off = 1'b1;
    max_cmp = (cfg.port_size() < 3'd4) ? cfg.port_size() : 3'd4;
    for (int p = 0; p < int'(cfg.num_ports); p++) begin
      for (int sz = 1; sz <= int'(max_cmp); sz++) begin
        for (int c = 0; c < 2; c++) begin
          a = {port_line(p, 8 + sz), 6'(($urandom_range(15, 0)) & ~((1 << sz) - 1))};
          a += 40'(1 << (sz - 1));
          old = shadow_get(a, 1 << (sz - 1));
          cmp = (c == 0) ? old : old ^ 64'h1;
          one_atomic(p, axl_ref_amo::AtopCompare, a, 3'(sz), rand_opnd(1 << (sz - 1)), cmp,
                     6'(p * 8 + 2));
        end
      end
    end
  endtask

  // Atomics the cache refuses: SLVERR, nothing written.
  task refused();
    axl_axi_txn t;
    bit [39:0] a;
    bit [63:0] prior;
    ctrl.chk_req_rules_off = 1'b1;
    a = {port_line(0, 0), 6'd8};
    prior = shadow_get(a, 8);
    // (Reserved AWATOP values are not sent: whether they return R beats is not defined.
    // Big-endian arithmetic is accepted: test amo_be.)
    t = gen.make(AXL_TXN_WRITE, 0, a, 1, 3'd2, axl_pkg::AXL_BURST_INCR, 6'd9);
    t.atop = {2'b10, 1'b0, 3'd0};
    t.kind = AXL_TXN_ATOMIC;
    t.fill_payload(AXL_STRB_FULL);
    expect_slverr(t, "two beats");
    t = atomic(0, {2'b10, 1'b0, 3'd0}, a, 3'd3, 64'd1, '0, 6'd9);
    t.lock = 1'b1;
    expect_slverr(t, "AWLOCK");
    t = atomic(0, {2'b10, 1'b0, 3'd0}, a, 3'd3, 64'd1, '0, 6'd9);
    t.burst = axl_pkg::AXL_BURST_FIXED;
    expect_slverr(t, "FIXED burst");
    if (cfg.port_bytes() >= 16) begin
      t = atomic(0, {2'b01, 1'b0, 3'd0}, {port_line(0, 0), 6'd0}, 3'd4, 64'd1, '0, 6'd9);
      expect_slverr(t, "Store of 16 bytes");
    end
    t = atomic(0, axl_ref_amo::AtopCompare, a, 3'd0, 64'd1, 64'd0, 6'd9);
    expect_slverr(t, "Compare of one byte");
    t = atomic(0, {2'b10, 1'b0, 3'd0}, a + 40'd2, 3'd2, 64'd1, '0, 6'd9);
    expect_slverr(t, "misaligned Load");
    t = atomic(0, axl_ref_amo::AtopSwap, a + 40'd1, 3'd1, 64'd1, '0, 6'd9);
    expect_slverr(t, "misaligned Swap");
    t = atomic(0, {2'b10, 1'b0, 3'd0}, env.ref_mem.map.spm_base + 40'h40, 3'd3, 64'd1, '0, 6'd9);
    expect_slverr(t, "scratchpad window");
    env.wait_quiet();
    // Nothing changed: read the location back through an atomic that adds zero.
    one_atomic(0, {2'b10, 1'b0, 3'd0}, a, 3'd3, 64'd0, '0, 6'd9);
    if (shadow_get(a, 8) != prior) fail("a refused atomic changed memory");
  endtask

  task expect_slverr(axl_axi_txn t, string what);
    do_txn(t);
    n_checked++;
    if (t.bresp != axl_pkg::AXL_RESP_SLVERR) begin
      fail($sformatf(
           "refused atomic (%s, %s): BRESP %0d, expected SLVERR",
           what,
           axl_ref_amo::name(
               t.atop
           ),
           t.bresp
           ));
    end
    foreach (t.rresp[i]) begin
      if (t.rresp[i] != axl_pkg::AXL_RESP_SLVERR) begin
        fail($sformatf(
             "refused atomic (%s): R beat %0d RRESP %0d, expected SLVERR", what, i, t.rresp[i]));
      end
    end
  endtask

  // Concurrent atomics to one location from every port; the serial-order check.
  task concurrent();
    axl_axi_txn q[$];
    axl_axi_txn t;
    bit [39:0] a;
    bit [63:0] v;
    bit [63:0] opnd;
    bit used[$];
    int pos[$];
    bit [63:0] cmpv;
    int found;
    int unsigned n;
    for (int round = 0; round < 2; round++) begin
      n = (round == 0) ? 8 : 4;
      a = {port_line(0, 5 + round), 6'd0};
      q.delete();
      traffic_on = 1'b1;
      fork
        plain_traffic();
      join_none
      for (int i = 0; i < ConcurrentPerPort; i++) begin
        for (int p = 0; p < int'(cfg.num_ports); p++) begin
          opnd = {$urandom(), $urandom()} | 64'h1;
          if (i % 5 == 4)
            t = atomic(p, axl_ref_amo::AtopSwap, a, 3'($clog2(n)), opnd, '0, 6'(16 + i % 8));
          else t = atomic(p, {2'b10, 1'b0, 3'd0}, a, 3'($clog2(n)), opnd, '0, 6'(16 + i % 8));
          q.push_back(t);
          submit(t);
        end
      end
      wait_all(q);
      traffic_on = 1'b0;
      env.wait_quiet();
      // Serial order: start from the value before the first atomic and take, each step, the
      // atomic whose old value is the current value.
      v = shadow_get(a, n);
      used.delete();
      pos.delete();
      foreach (q[i]) begin
        used.push_back(1'b0);
        pos.push_back(-1);
      end
      for (int step = 0; step < q.size(); step++) begin
        found = -1;
        foreach (q[i]) begin
          if (!used[i] && q[i].bresp == axl_pkg::AXL_RESP_OKAY && atomic_old(q[i]) == v) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "concurrent atomics at %h: after %0d steps no atomic returned %h", a, step, v));
          break;
        end
        used[found] = 1'b1;
        pos[found]  = step;
        axl_ref_amo::operands(q[found].atop, a, q[found].size, q[found].wdata[0], cfg.port_bytes(),
                              opnd, cmpv);
        v = axl_ref_amo::apply(q[found].atop, n, atomic_old(q[found]), opnd, cmpv);
        n_checked++;
      end
      shadow_set(a, n, v);
      // Each port's atomics keep their AW order in the serial order.
      for (int i = 0; i < q.size(); i++) begin
        if (pos[i] < 0) continue;
        for (int j = 0; j < q.size(); j++) begin
          if (pos[j] >= 0 && q[j].port == q[i].port && q[j].t_addr < q[i].t_addr &&
              pos[j] > pos[i]) begin
            fail($sformatf(
                 "port %0d: atomic at AW %0d performed before the one at AW %0d",
                 q[i].port,
                 q[i].t_addr,
                 q[j].t_addr
                 ));
          end
        end
      end
      t = gen.line_read(0, a[39:6], 6'd1);
      do_txn(t);
      if (axl_ref_amo::returned(a, n, t.rdata[0], cfg.port_bytes()) != v) begin
        fail($sformatf(
             "concurrent atomics at %h: final %h, serial order ends at %h",
             a,
             axl_ref_amo::returned(
                 a, n, t.rdata[0], cfg.port_bytes()
             ),
             v
             ));
      end
    end
  endtask

endclass
