// Memory-side manager: derived sizes and the downstream ID layout, shared by the manager's
// modules only.
//
// Downstream IDs (MemIdW = 6 bits), unique while outstanding:
//   read  ID = {local bank index (2 bits), MSHR index (4 bits)}
//   write ID = {local bank index (2 bits), write-back record index (4 bits)}
// The local bank index l names the served bank l * NumMemPorts + MemIdx. Fields narrower in a
// configuration are zero-extended in place, so the layout is the same in every configuration.
package axl_mem_pkg;

  // Bit position of the local bank index in a downstream ID.
  localparam int unsigned IdBankLsb = axl_pkg::MshrIdxW;
  // Most outstanding write-backs tracked for the same-line check of refills, per manager port
  // (two banks of axl_pkg::MaxWbOut write-backs outstanding each).
  localparam int unsigned MaxWbTrack = 32;

  // Banks served by one manager port.
  function automatic int unsigned mem_local_banks(int unsigned num_banks,
                                                  int unsigned num_mem_ports);
    return num_banks / num_mem_ports;
  endfunction

  // Bank-index bits that select the manager port (bank bit 0 with two manager ports).
  function automatic int unsigned mem_port_sel_w(int unsigned num_mem_ports);
    return (num_mem_ports > 1) ? 1 : 0;
  endfunction

  // Write-back tracking entries: every write-back the served banks can have outstanding
  // (num_wb_out = axl_pkg::cfg_wb_out per bank), at most MaxWbTrack.
  function automatic int unsigned mem_wb_track(int unsigned num_banks, int unsigned num_mem_ports,
                                               int unsigned num_wb_out);
    int unsigned n;
    n = mem_local_banks(num_banks, num_mem_ports) * num_wb_out;
    return (n < MaxWbTrack) ? n : MaxWbTrack;
  endfunction

  // Combined response of the beats of one burst: DECERR over SLVERR over OKAY. EXOKAY is never
  // expected on a non-exclusive burst and counts as OKAY.
  function automatic axl_pkg::axl_resp_e resp_merge(axl_pkg::axl_resp_e a, axl_pkg::axl_resp_e b);
    axl_pkg::axl_resp_e r;
    if ((a == axl_pkg::AXL_RESP_DECERR) || (b == axl_pkg::AXL_RESP_DECERR)) begin
      r = axl_pkg::AXL_RESP_DECERR;
    end else if ((a == axl_pkg::AXL_RESP_SLVERR) || (b == axl_pkg::AXL_RESP_SLVERR)) begin
      r = axl_pkg::AXL_RESP_SLVERR;
    end else begin
      r = axl_pkg::AXL_RESP_OKAY;
    end
    return r;
  endfunction

endpackage
