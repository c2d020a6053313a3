// Register map and access rules (registers.rst, "Access rules and errors", "Register map"):
// reset value of every register; PSLVERR and PRDATA = 0 on every unmapped word offset and
// every misaligned address, with no state change; PSLVERR on a write to each register without
// a writable field; the directed boundaries of the PSLVERR table that need no other state;
// then random writes with random byte strobes to every writable register, each compared with a
// shadow model of RW, RO, W1C, WC and WO fields, reserved and absent bits, and the PSLVERR
// predicate; last, every register read back against the shadow. Included in tb_axl_regs_env.

logic [31:0] sh[string];  // expected read value of every register, by name

// The write rules of the PSLVERR table that depend on the new value nv only (and on the
// shadow). The rules on the maintenance queue and the drains are checked by t_mnt and t_drain.
function automatic bit legal(string r, logic [31:0] nv);
  longint unsigned a;
  longint unsigned b;
  logic [15:0] w;
  if (read_only(r)) return 1'b0;
  if (r == "SCRUB_INTERVAL") return m.fx(r, "INTERVAL", nv) != 0;
  if (r == "PF_CTRL") begin
    a = m.fx(r, "STREAMS", nv);
    b = m.fx(r, "MSHR_RESERVE", nv);
    return a >= 1 && a <= Cfg.NumStreams && b < Cfg.NumMshr;
  end
  if (r == "PF_DEPTH") begin
    a = m.fx(r, "MAX_DEPTH", nv);
    b = m.fx(r, "BUDGET", nv);
    return a >= 1 && a <= Cfg.PfBudget && b >= 1 && b <= Cfg.PfBudget;
  end
  if (r.len() == 10 && r.substr(0, 8) == "PART_WAYS" && r.substr(9, 9).atoi() < NP) begin
    w = 16'(m.fx(r, "WAYS", nv)) & WayMask;
    return w != 0 && (w & sh["SPM_WAYS"][15:0]) == 0;
  end
  if (r == "SPM_BASE_LO" || r == "SPM_BASE_HI") return sh["SPM_WAYS"] == 0;
  if (r == "MNT_CMD") return m.fx(r, "OP", nv) != 3 && m.fx(r, "SCOPE", nv) < 6;
  if (r == "MNT_SETWAY") begin
    return m.fx(r, "WAY", nv) < NW && m.fx(r, "BANK", nv) < NB && m.fx(r, "SET", nv) < Sets;
  end
  if (r == "MNT_PART") return m.fx(r, "PART", nv) < NP;
  if (r == "INJ_SETWAY") return m.fx(r, "WAY", nv) < NW && m.fx(r, "SET", nv) < Sets;
  return 1'b1;
endfunction

// Random data for register r: half fully random, half with the constrained fields in range.
function automatic logic [31:0] rand_data(string r);
  logic [31:0] d;
  d = $urandom();
  if ($urandom_range(1, 0) == 0) return d;
  if (r == "SCRUB_INTERVAL" && m.fx(r, "INTERVAL", d) == 0) d |= 32'h1;
  if (r == "PF_CTRL") begin
    d = (d & ~m.fmask(r, "STREAMS") & ~m.fmask(r, "MSHR_RESERVE")) |
        m.fv(r, "STREAMS", $urandom_range(Cfg.NumStreams, 1)) |
        m.fv(r, "MSHR_RESERVE", $urandom_range(Cfg.NumMshr - 1, 0));
  end
  if (r == "PF_DEPTH") begin
    d = (d & ~m.fmask(r, "MAX_DEPTH") & ~m.fmask(r, "BUDGET")) |
        m.fv(r, "MAX_DEPTH", $urandom_range(Cfg.PfBudget, 1)) |
        m.fv(r, "BUDGET", $urandom_range(Cfg.PfBudget, 1));
  end
  if (r.len() == 10 && r.substr(0, 8) == "PART_WAYS") d[$urandom_range(NW-1, 0)] = 1'b1;
  if (r == "MNT_CMD") begin
    d = (d & ~m.fmask(r, "OP") & ~m.fmask(r, "SCOPE")) | m.fv(r, "OP", $urandom_range(2, 0)) |
        m.fv(r, "SCOPE", $urandom_range(5, 0));
  end
  if (r == "MNT_SETWAY" || r == "INJ_SETWAY") begin
    d = (d & ~m.fmask(r, "WAY") & ~m.fmask(r, "SET")) | m.fv(r, "WAY", $urandom_range(NW - 1, 0)) |
        m.fv(r, "SET", $urandom_range(Sets - 1, 0));
  end
  if (r == "MNT_SETWAY") d = (d & ~m.fmask(r, "BANK")) | m.fv(r, "BANK", $urandom_range(NB - 1, 0));
  if (r == "MNT_PART") d = (d & ~m.fmask(r, "PART")) | m.fv(r, "PART", $urandom_range(NP - 1, 0));
  return d;
endfunction

// Expected value after a successful write of d with strobes s over old value o.
function automatic logic [31:0] written(string r, logic [31:0] o, logic [31:0] d, logic [3:0] s);
  tb_axl_regs_map::reg_t x;
  logic [31:0] bm;
  logic [31:0] nv;
  x  = m.get(r);
  bm = strb_mask(s);
  nv = (o & ~bm) | (d & bm);
  return (nv & x.rw & impl_mask(r)) | (o & x.ro) | (o & x.w1c & ~(d & bm));
endfunction

// One write with strobes through the shadow: expected PSLVERR from the rules, then a read back.
task automatic wr_shadow(input string r, input logic [31:0] d, input logic [3:0] s);
  logic [31:0] v;
  logic err;
  logic [31:0] nv;
  bit ok;
  nv = (sh[r] & ~strb_mask(s)) | (d & strb_mask(s));
  ok = legal(r, nv);
  apb(1'b1, 12'(m.off(r)), d, s, v, err);
  chk($sformatf("PSLVERR of a write of 0x%08h strobes %b to %s", d, s, r), err, !ok);
  chk({"PRDATA of a write to ", r}, v, 0);
  if (ok) sh[r] = written(r, sh[r], d, s);
  // A partition drain finishes a few clk_i cycles after its write, maybe after PREADY.
  rd_chk(r, sh[r], (r == "IRQ_STATUS") ? ~m.fmask(r, "DRAIN_DONE") : '1);
endtask

task automatic t_access();
  logic [31:0] v;
  logic err;
  string writable[$];
  string r;
  $display("[%0d] t_access", Idx);
  foreach (m.regs[i]) sh[m.regs[i].name] = reset_of(m.regs[i].name);
  // The configuration rules give the IP-XACT reset values in the Gateway configuration.
  if (Cfg == CfgGateway) begin
    foreach (m.regs[i]) begin
      chk({"reset rule of ", m.regs[i].name, " against IP-XACT"}, sh[m.regs[i].name],
          m.regs[i].reset);
    end
  end
  // Identification as registers.rst, "Initialization", requires it.
  rd_chk("ID", 32'h4158_4C32, '1);
  rd_fld("VERSION", "MAJOR", 1);
  // Reset values of every register.
  foreach (m.regs[i]) rd_chk(m.regs[i].name, sh[m.regs[i].name], '1);
  // Every word offset not in the map, read; one in eight written too.
  for (int unsigned a = 0; a < 4096; a += 4) begin
    if (m.by_off.exists(a)) continue;
    apb(1'b0, 12'(a), '0, 4'h0, v, err);
    chk($sformatf("PSLVERR of a read of unmapped 0x%03h", a), err, 1);
    chk($sformatf("PRDATA of a read of unmapped 0x%03h", a), v, 0);
    if ((a & 32'h1C) == 0) begin
      apb(1'b1, 12'(a), $urandom(), 4'hF, v, err);
      chk($sformatf("PSLVERR of a write of unmapped 0x%03h", a), err, 1);
      chk($sformatf("PRDATA of a write of unmapped 0x%03h", a), v, 0);
    end
  end
  // Misaligned addresses of every register, read and write.
  foreach (m.regs[i]) begin
    for (int unsigned b = 1; b < 4; b++) begin
      apb(1'b0, 12'(m.regs[i].off + b), '0, 4'h0, v, err);
      chk($sformatf("PSLVERR of a read of misaligned 0x%03h", m.regs[i].off + b), err, 1);
      chk($sformatf("PRDATA of a read of misaligned 0x%03h", m.regs[i].off + b), v, 0);
      apb(1'b1, 12'(m.regs[i].off + b), 32'h0, 4'hF, v, err);
      chk($sformatf("PSLVERR of a write of misaligned 0x%03h", m.regs[i].off + b), err, 1);
    end
  end
  foreach (m.regs[i]) rd_chk(m.regs[i].name, sh[m.regs[i].name], '1);
  // The registers registers.rst lists without a writable field are the map's read-only ones.
  foreach (m.regs[i]) begin
    r = m.regs[i].name;
    chk({"read-only register per the PSLVERR table: ", r}, read_only(r),
        r inside {"ID", "VERSION", "CONFIG0", "CONFIG1", "MNT_STATUS", "ERR_ADDR_LO",
                  "ERR_ADDR_HI", "ERR_MISC"} || (r.len() > 7 && r.substr(
        0, 6) == "PMU_OCC") || (r.len() == 11 && r.substr(0, 2) == "PMU" && r.substr(5, 7
        ) == "CNT"));
    if (read_only(r)) begin
      wr(r, $urandom(), 1'b1);
      wr(r, 32'hFFFF_FFFF, 1'b1);
      rd_chk(r, sh[r], '1);
    end else if (r != "SPM_WAYS") begin
      writable.push_back(r);
    end
  end
  // Directed boundaries of the PSLVERR table.
  wr("SCRUB_INTERVAL", 32'h0, 1'b1);
  wr("SCRUB_INTERVAL", 32'h1, 1'b0);
  sh["SCRUB_INTERVAL"] = 32'h1;
  wr("PF_CTRL", m.fv("PF_CTRL", "STREAMS", 0), 1'b1);
  if (Cfg.NumStreams < 31) wr("PF_CTRL", m.fv("PF_CTRL", "STREAMS", Cfg.NumStreams + 1), 1'b1);
  wr("PF_CTRL", m.fv("PF_CTRL", "STREAMS", 1) | m.fv("PF_CTRL", "MSHR_RESERVE", Cfg.NumMshr), 1'b1);
  wr("PF_CTRL", m.fv("PF_CTRL", "STREAMS", Cfg.NumStreams) | m.fv(
     "PF_CTRL", "MSHR_RESERVE", Cfg.NumMshr - 1), 1'b0);
  sh["PF_CTRL"] = m.fv("PF_CTRL", "STREAMS", Cfg.NumStreams) |
      m.fv("PF_CTRL", "MSHR_RESERVE", Cfg.NumMshr - 1);
  wr("PF_DEPTH", m.fv("PF_DEPTH", "MAX_DEPTH", 0) | m.fv("PF_DEPTH", "BUDGET", 1), 1'b1);
  wr("PF_DEPTH", m.fv("PF_DEPTH", "MAX_DEPTH", 1) | m.fv("PF_DEPTH", "BUDGET", 0), 1'b1);
  wr("PF_DEPTH", m.fv("PF_DEPTH", "MAX_DEPTH", Cfg.PfBudget + 1) | m.fv("PF_DEPTH", "BUDGET", 1),
     1'b1);
  wr("PF_DEPTH", m.fv("PF_DEPTH", "MAX_DEPTH", 1) | m.fv("PF_DEPTH", "BUDGET", Cfg.PfBudget + 1),
     1'b1);
  wr("PF_DEPTH", m.fv("PF_DEPTH", "MAX_DEPTH", Cfg.PfBudget) | m.fv("PF_DEPTH", "BUDGET", 1), 1'b0);
  sh["PF_DEPTH"] = m.fv("PF_DEPTH", "MAX_DEPTH", Cfg.PfBudget) | m.fv("PF_DEPTH", "BUDGET", 1);
  wr("PART_WAYS0", 32'h0, 1'b1);
  if (NW < 16) wr("PART_WAYS0", 32'hFFFF & ~32'(WayMask), 1'b1);
  for (int n = NP; n < MaxParts; n++) begin
    wr($sformatf("PART_WAYS%0d", n), 32'h1, 1'b0);
    rd_chk($sformatf("PART_WAYS%0d", n), 32'h0, '1);
  end
  // At reset every partition holds every way: any scratchpad way overlaps one.
  wr("SPM_WAYS", 32'h1, 1'b1);
  wr("SPM_WAYS", 32'(WayMask), 1'b1);
  rd_chk("SPM_WAYS", 32'h0, '1);
  wr("MNT_CMD", m.fv("MNT_CMD", "OP", 3), 1'b1);
  wr("MNT_CMD", m.fv("MNT_CMD", "SCOPE", 6), 1'b1);
  wr("MNT_CMD", m.fv("MNT_CMD", "SCOPE", 7) | m.fv("MNT_CMD", "GO", 1), 1'b1);
  if (NW < 16) wr("MNT_SETWAY", m.fv("MNT_SETWAY", "WAY", NW), 1'b1);
  if (NB < 4) wr("MNT_SETWAY", m.fv("MNT_SETWAY", "BANK", NB), 1'b1);
  wr("MNT_SETWAY", m.fv("MNT_SETWAY", "SET", Sets), 1'b1);
  wr("MNT_SETWAY", m.fv("MNT_SETWAY", "SET", Sets - 1) | m.fv("MNT_SETWAY", "WAY", NW - 1) | m.fv(
     "MNT_SETWAY", "BANK", NB - 1), 1'b0);
  sh["MNT_SETWAY"] = m.fv("MNT_SETWAY", "SET", Sets - 1) | m.fv("MNT_SETWAY", "WAY", NW - 1) |
      m.fv("MNT_SETWAY", "BANK", NB - 1);
  if (NP < 8) wr("MNT_PART", m.fv("MNT_PART", "PART", NP), 1'b1);
  if (NW < 16) wr("INJ_SETWAY", m.fv("INJ_SETWAY", "WAY", NW), 1'b1);
  wr("INJ_SETWAY", m.fv("INJ_SETWAY", "SET", Sets), 1'b1);
  // Without ARM the injection fields are plain storage (the ARM rules do not apply).
  wr("INJ_CTRL", m.fv("INJ_CTRL", "BITPOS", 127) | m.fv("INJ_CTRL", "BANK", 3), 1'b0);
  sh["INJ_CTRL"] = m.fv("INJ_CTRL", "BITPOS", 127) | m.fv("INJ_CTRL", "BANK", 3);
  chk("inj_o strobes without ARM", inj_cnt, 0);
  chk("commands issued without GO", taken_cnt, 0);
  foreach (m.regs[i]) rd_chk(m.regs[i].name, sh[m.regs[i].name], '1);
  // Random writes with random strobes (a zero strobe included) to every writable register.
  // GO, ARM and PMU_CTRL.ENABLE stay zero here: their effects are the other tests' subject.
  for (int unsigned k = 0; k < 25 * writable.size(); k++) begin
    logic [31:0] d;
    logic [ 3:0] s;
    r = writable[$urandom_range(writable.size()-1, 0)];
    d = rand_data(r);
    if (r == "MNT_CMD") d &= ~m.fmask(r, "GO");
    if (r == "INJ_CTRL") d &= ~m.fmask(r, "ARM");
    if (r == "PMU_CTRL") d &= ~m.fmask(r, "ENABLE");
    s = ($urandom_range(3, 0) == 0) ? 4'hF : 4'($urandom());
    wr_shadow(r, d, s);
  end
  chk("inj_o strobes without ARM", inj_cnt, 0);
  chk("commands issued without GO", taken_cnt, 0);
  // A partition mask write sets DRAIN_BUSY; with every bank idle it clears and raises
  // DRAIN_DONE. One more write makes sure of a drain after the last clear.
  wr("PART_WAYS0", 32'(WayMask));
  sh["PART_WAYS0"] = 32'(WayMask);
  cwait(20);
  sh["IRQ_STATUS"] |= m.fv("IRQ_STATUS", "DRAIN_DONE", 1);
  foreach (m.regs[i]) rd_chk(m.regs[i].name, sh[m.regs[i].name], '1);
  // The document's reset values again for the tests that follow.
  reset_both();
  foreach (m.regs[i]) sh[m.regs[i].name] = reset_of(m.regs[i].name);
  foreach (m.regs[i]) rd_chk(m.regs[i].name, sh[m.regs[i].name], '1);
endtask
