# Integration constraints template of one axl_l2c instance in an SoC. Copy it into the SoC's
# constraints, set the variables of the first block, and source it once per instance.
# doc/integration.rst, "Constraints", explains it. The maximum delays are shares of the clock
# periods; the minimum delays are times, written in picoseconds and scaled by L2C_PS to the
# time unit of the SoC's libraries.
#
# Clocks: the SoC defines its own clocks; this file only names the ones that reach clk_i and
# pclk_i of the instance (L2C_CORE_CLOCK, L2C_APB_CLOCK). Both must be defined before it.
#
# I/O budgets: the AXI ports and the interrupts are synchronous to clk_i, the APB port to
# pclk_i. Each input's maximum delay is the part of the period the SoC spends before the port
# (launching flop and wires), each output's the part it spends after it (wires, capturing logic
# and setup). The defaults are the budgets the block is signed off with (syn/constraints.sdc,
# the whole top level): 20% of each period outside every AXI, APB and interrupt port, and the
# block needs the remaining 80%; an SoC that spends more outside a port must check the block's
# paths at that port against the smaller rest. The block's port paths are not all short:
# - AXI subordinate ports: BVALID and the B payload are registers; AWREADY, WREADY and ARREADY
#   are computed from registers only (queue room, a free write payload entry, the
#   outstanding-read count). R (RVALID, RDATA, RID, RRESP, RLAST) comes through the R output FIFO, which
#   falls through when empty: from the reorder buffer's line storage through the beat select,
#   or, for a read response that the reorder buffer passes on at once (bypass), from the
#   crossbar's response register through the bypass's candidate match in the same cycle. The
#   AR inputs (ARVALID and the AR payload), on a port with no read queued, pass the AXI checks,
#   the split contexts' selection and the reorder slot allocation in the cycle they arrive,
#   into the line request register and the bypass candidates' slot registers. AWVALID and the
#   AW payload enter the AW queue; the W inputs are merged under their strobes into the line
#   buffer, WLAST compared with a registered flag.
# - AXI manager ports: every output (AW, W, AR, BREADY, RREADY) is a register; the inputs pass
#   a few gates into registers (AWREADY, WREADY, ARREADY into the channel stage registers, the R
#   payload into the beat register, RVALID into the fill slots' clock-gate enables).
# - APB: PRDATA, PREADY and PSLVERR are a few gates of response select after pclk_i registers;
#   the inputs pass the request decode into the crossing's payload register and the response
#   capture.
# - interrupts: registers.
# Minimum delays (hold at the fast corner): L2C_IN_MIN_PS at every input, the least
# clock-to-output of the launching flop (32 ps: DFFHQNx1_ASAP7_75t_R, CLK to QN, at the fast
# corner); L2C_OUT_MIN_PS at every output, minus the hold time of the receiving flop (-35 ps:
# DFFASRHQNx1_ASAP7_75t_R, D to CLK, the largest entry of its fast-corner hold table). These
# are the block's sign-off figures on ASAP7; set the SoC's own flops' figures.
#
# Clock-domain crossing: the only paths between the two clocks inside the block are the two
# axl_cdc_handshake cells of the register block (u_regs/i_cdc_req: APB request into clk_i;
# u_regs/i_cdc_rsp: response back to pclk_i). Each holds its payload register (src_data_q)
# stable from before its request level rises until after the acknowledge; the destination copies
# it (dst_data_q) only after the request has passed the two-flop synchronizer u_sync_req. The
# constraints bind those cells only, not the clock pair, so that other crossings between the
# same clocks elsewhere in the SoC keep their own constraints:
# - a data-path maximum delay (clock latency ignored: the clocks have no phase relation) of one
#   clk_i period from each payload register to the capture register, and from each request
#   (src_req_q) and acknowledge (dst_ack_q) register to its synchronizer's first flop;
# - no hold check on those paths: there is no edge pair to check hold against, the payload is
#   held by the protocol and the synchronizer resolves a level that changes at its edge.
# The synchronizer flops themselves (u_sync_*/sync_q) are candidates for the library's
# synchronizer cells or a don't-touch attribute in the SoC flow.
# Every collection below must be non-empty: the file stops with an error if the instance path
# or the netlist's names do not match, instead of constraining nothing.

# ---- Set for the SoC ----------------------------------------------------------------------
set L2C_INST u_l2c                   ;# hierarchical path of the axl_l2c instance
set L2C_CORE_CLOCK l2c_clk           ;# SoC clock on clk_i
set L2C_APB_CLOCK apb_clk            ;# SoC clock on pclk_i
set L2C_AXI_IN_SHARE 0.2             ;# share of the clk_i period before an AXI input
set L2C_AXI_OUT_SHARE 0.2            ;# share of the clk_i period after an AXI or irq output
set L2C_APB_IN_SHARE 0.2             ;# share of the pclk_i period before an APB input
set L2C_APB_OUT_SHARE 0.2            ;# share of the pclk_i period after an APB output
set L2C_IN_MIN_PS 32.0               ;# earliest change after the clock edge at an input (ps)
set L2C_OUT_MIN_PS -35.0             ;# minus the receiving flop's hold at an output (ps)
set L2C_PS 1.0                       ;# one ps in the libraries' time unit (0.001 for ns)
# Ports of the instance as the SoC netlist sees them: pins of the instance when the block is
# kept as a hierarchy level; with a flat netlist, replace these by the SoC nets' drivers.
set L2C_PIN_SEP /
# -------------------------------------------------------------------------------------------

proc l2c_need {what coll} {
  if {[llength $coll] == 0} {
    error "integration.sdc: no $what found for instance $::L2C_INST"
  }
  return $coll
}

# Cells under the instance that match the pattern: with the block's hierarchy kept (levels
# separated by /), else with the block flattened into the instance (levels joined by '.' in the
# cell name).
proc l2c_cells {what pattern} {
  set c [get_cells -quiet "$::L2C_INST/$pattern"]
  if {[llength $c] == 0} {
    set c [get_cells -quiet "$::L2C_INST/[string map {/ .} $pattern]"]
  }
  return [l2c_need $what $c]
}

proc l2c_pins {pattern} {
  return [get_pins -quiet "$::L2C_INST$::L2C_PIN_SEP$pattern"]
}

set core_clk [l2c_need "clock $L2C_CORE_CLOCK" [get_clocks -quiet $L2C_CORE_CLOCK]]
set apb_clk [l2c_need "clock $L2C_APB_CLOCK" [get_clocks -quiet $L2C_APB_CLOCK]]
set core_period [get_property $core_clk period]
set apb_period [get_property $apb_clk period]

# ---- I/O budgets --------------------------------------------------------------------------
set apb_in {}
foreach p {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*} {
  set apb_in [concat $apb_in [l2c_pins $p]]
}
set apb_in [l2c_need "APB inputs" $apb_in]
set apb_out [l2c_need "APB outputs" [concat [l2c_pins {prdata_o*}] [l2c_pins pready_o] \
    [l2c_pins pslverr_o]]]
set axi_in [l2c_need "AXI inputs" [concat [l2c_pins {s_axi_*_i*}] [l2c_pins {m_axi_*_i*}]]]
set axi_out [l2c_need "AXI outputs" [concat [l2c_pins {s_axi_*_o*}] [l2c_pins {m_axi_*_o*}] \
    [l2c_pins {irq_*_o}]]]
set in_min [expr {$L2C_IN_MIN_PS * $L2C_PS}]
set out_min [expr {$L2C_OUT_MIN_PS * $L2C_PS}]
set_input_delay -clock $core_clk -max [expr {$L2C_AXI_IN_SHARE * $core_period}] $axi_in
set_input_delay -clock $core_clk -min $in_min $axi_in
set_output_delay -clock $core_clk -max [expr {$L2C_AXI_OUT_SHARE * $core_period}] $axi_out
set_output_delay -clock $core_clk -min $out_min $axi_out
set_input_delay -clock $apb_clk -max [expr {$L2C_APB_IN_SHARE * $apb_period}] $apb_in
set_input_delay -clock $apb_clk -min $in_min $apb_in
set_output_delay -clock $apb_clk -max [expr {$L2C_APB_OUT_SHARE * $apb_period}] $apb_out
set_output_delay -clock $apb_clk -min $out_min $apb_out
# The resets are asynchronous at the ports; the block synchronizes their deassertion.
set_false_path -through [l2c_need "reset inputs" [concat [l2c_pins rst_ni] [l2c_pins presetn_i]]]
# Functional timing: the scan test mode input is static and 0 in functional operation
# (doc/integration.rst, "Test and DFT"); 0 selects the clock gates' functional enables and the
# synchronized resets. The SoC's scan-mode constraints set it to 1 instead.
set_case_analysis 0 [l2c_need "test mode input" [l2c_pins test_mode_i]]

# ---- Clock-domain crossing of the register block --------------------------------------------
foreach x {i_cdc_req i_cdc_rsp} {
  set src_data [l2c_cells "$x payload register" "u_regs/$x/src_data_q*"]
  set dst_data [l2c_cells "$x capture register" "u_regs/$x/dst_data_q*"]
  set src_req [l2c_cells "$x request register" "u_regs/$x/src_req_q*"]
  set dst_ack [l2c_cells "$x acknowledge register" "u_regs/$x/dst_ack_q*"]
  set sync_req [l2c_cells "$x request synchronizer" "u_regs/$x/u_sync_req/sync_q*0*"]
  set sync_ack [l2c_cells "$x acknowledge synchronizer" "u_regs/$x/u_sync_ack/sync_q*0*"]
  foreach {from to} [list $src_data $dst_data $src_req $sync_req $dst_ack $sync_ack] {
    set_max_delay -ignore_clock_latency $core_period -from $from -to $to
    set_false_path -hold -from $from -to $to
  }
}
