# Integration constraints template of one axl_l2c instance in an SoC, written for OpenSTA
# (OpenROAD): another STA tool needs its own forms of get_property, get_full_name and
# all_registers. Copy it into the SoC's constraints, set the variables of the first block, and
# source it once per instance, after the SoC's create_clock commands. doc/integration.rst,
# "Constraints", explains it. The maximum delays are shares of the clock periods; the minimum
# delays are times, written in picoseconds and scaled by L2C_PS to the time unit of the SoC's
# libraries.
#
# Clocks: create_clock is the SoC's; this file only names the SoC clocks that reach clk_i and
# pclk_i of the instance (L2C_CORE_CLOCK, L2C_APB_CLOCK). Do not declare these two clocks
# asynchronous with set_clock_groups, and set no false path between them: in OpenSTA a clock
# group (-asynchronous, -logically_exclusive or -physically_exclusive) removes every path between
# its clocks, and a false path outranks any maximum delay, before or after this file, so the
# crossing bound of the last block would bind nothing and the crossing paths would go untimed,
# without a message. The maximum delays and the hold false paths of the last block are the
# exceptions between these two clocks; any other crossing of the SoC between them takes its own
# per-path exceptions.
#
# I/O budgets: the AXI ports and the interrupts are synchronous to clk_i, the APB port to
# pclk_i. Each input's maximum delay is the part of the period the SoC spends before the port
# (launching flop and wires), each output's the part it spends after it (wires, capturing logic
# and setup). The defaults are the shares the block was signed off with: syn/constraints.sdc
# gives every top-level port SOC_SHARE (20%) of its clock's period outside the block (its
# set_input_delay and set_output_delay on apb_in, apb_out, soc_in and soc_out), and the block's
# paths at the ports were timed against the remaining 80%. What the delays below do depends on
# the run:
# - flat SoC run (the block's netlist inside the SoC's): with the instance kept as a hierarchy
#   level the delays land on its hierarchical pins, which OpenSTA (3.1.0) accepts without a
#   warning and which start and end no path, so they constrain nothing (with the instance
#   flattened, L2C_HIER_PINS 0, they are not set at all). The
#   paths through the ports run from the SoC's flops to the block's flops and are timed by the
#   SoC's own clocks and constraints. The integrator checks those paths there (for example
#   report_checks -through the instance pins), and checks that the SoC's part of each (from its
#   flop's clock pin to the port, or from the port to its flop's setup) stays within the share:
#   the block's part was signed off against the rest only.
# - hierarchical flow (the block timed on its own as the top design, and the SoC top timed with
#   the block's abstract or timing model): the budgets are checks only in the block-level run,
#   where the ports are ports. The block as shipped was signed off with syn/constraints.sdc,
#   not with this file; a block-level run of the SoC's own takes the delays below onto
#   get_ports. At the SoC top the abstract's arcs are timed against the SoC's flops, again by
#   the SoC's clocks and constraints.
# Where the delays count from: the ones below count from the clock's ideal edge (no
# -reference_pin). syn/constraints.sdc counts every port delay from the clock pin of one leaf
# flop of the block's tree (-reference_pin, the first flop of that clock by name), that is from
# the clock's arrival at the block's leaves after clock-tree synthesis. That sign-off assumes
# that the SoC's flop on the other side of each port is clocked at the same time as the block's
# leaf flops: the SoC's clock-tree synthesis must balance the block's clock insertion delay (from
# clk_i and pclk_i to the block's leaves) against the SoC's own tree. A block-level run with
# propagated clocks and the delays below from the ideal edge puts the block's whole insertion
# delay into every input's hold check; give them -reference_pin of a leaf flop's clock pin
# there, as syn/constraints.sdc does.
# The block's port paths are not all short:
# - AXI subordinate ports: BVALID and the B payload are registers; AWREADY, WREADY and ARREADY
#   are computed from registers only (queue room, a free write payload entry, the
#   outstanding-read count). R (RVALID, RDATA, RID, RRESP, RLAST) comes through the R output
#   FIFO, which falls through when empty: from the reorder buffer's line storage through the
#   beat select, or, for a read response that the reorder buffer passes on at once (bypass),
#   from the crossbar's response register through the bypass's candidate match in the same
#   cycle. The AR inputs (ARVALID and the AR payload), on a port with no read queued, pass the
#   AXI checks, the split contexts' selection and the reorder slot allocation in the cycle they
#   arrive, into the line request register and the bypass candidates' slot registers. AWVALID
#   and the AW payload enter the AW queue; the W inputs are merged under their strobes into the
#   line buffer, WLAST compared with a registered flag.
# - AXI manager ports: every output (AW, W, AR, BREADY, RREADY) is a register; the inputs pass
#   a few gates into registers (AWREADY, WREADY, ARREADY into the channel stage registers, the R
#   payload into the beat register, RVALID into the fill slots' clock-gate enables).
# - APB: PRDATA, PREADY and PSLVERR are a few gates of response select after pclk_i registers;
#   the inputs pass the request decode into the crossing's payload register and the response
#   capture.
# - interrupts: registers.
# Minimum delays (hold at the fast corner): L2C_IN_MIN_PS at every input, the earliest change
# after the launching clock edge: 32 ps, the smallest clock-to-output of the ASAP7 RVT library's
# edge-triggered flops at the fast corner (DFFHQNx1_ASAP7_75t_R, CLK to QN, 32.2 ps at the
# smallest slew and load), a safe minimum for any launching flop of that library (the flops the
# flow maps are slower: DFFASRHQNx1_ASAP7_75t_R 36.5 ps, DFFHQx4_ASAP7_75t_R 46.2 ps);
# L2C_OUT_MIN_PS at every output, minus the hold time of the receiving flop (-35 ps:
# DFFASRHQNx1_ASAP7_75t_R, D to CLK, 34.6 ps, the largest entry of its fast-corner hold table;
# DFFHQx4_ASAP7_75t_R 33.8 ps). These are the block's sign-off figures on ASAP7; set the SoC's
# own flops' figures.
#
# Resets: rst_ni and presetn_i go from the pins straight into the block's reset synchronizers
# (axl_rst_sync: u_rst_sync_core on clk_i, u_regs/i_apb_rst_sync on pclk_i), whose first stage
# is asynchronous by design: the pin clears the chain at once and its deassertion is sampled by
# a chain of flops that resolves a level changing at its edge. The recovery and removal of the
# deassertion are timed at the synchronizers' outputs, from the chain's last flop into the
# domain's flops, so the pins take a false path (syn/constraints.sdc, the block's own sign-off,
# has none: doc/synthesis.rst, "Constraints").
#
# Clock-domain crossing: the only paths between the two clocks inside the block are the two
# axl_cdc_handshake cells of the register block (u_regs/i_cdc_req: APB request into clk_i;
# u_regs/i_cdc_rsp: response back to pclk_i). Each holds its payload register stable from the
# source edge that raises the request until after the acknowledge; the destination copies it
# into its output register only after the request has passed the two-flop synchronizer
# u_sync_req, and the acknowledge crosses back through u_sync_ack. The constraints bind those
# cells only, not the clock pair, so that other crossings between the same clocks elsewhere in
# the SoC keep their own constraints. The cells' registers are found by their clock and by the
# cell's instance path (the register names themselves differ between synthesis tools: Yosys
# names a flop after the net it drives, e.g. u_regs.i_cdc_req.dst_data_o[3]$_DFFE_PP_ for the
# capture register dst_data_q): the registers under u_regs/i_cdc_req or u_regs/i_cdc_rsp, with
# the levels joined by / (hierarchy kept) or . (hierarchy flattened by synthesis), split by the
# clock at their clock pins. Between those two sets run exactly the crossing paths: source to
# destination the payload into the capture register and the request into u_sync_req's first
# flop, destination to source the acknowledge into u_sync_ack's first flop. Each path is bound
# from its launching clock into the cell's registers on the other clock, and from the cell's
# registers on the launching clock into the other clock, so that a register named outside the
# cell's path (a capture flop named after the parent's net) is still bound through the other end.
# - a data-path maximum delay (clock latency ignored, -ignore_clock_latency: the clocks have no
#   phase relation) of one period of the capturing clock. That is the cell's own rule
#   (rtl/common/axl_cdc_handshake.sv: the payload needs a bound below one destination period).
#   The payload and the request change at the same source edge; the destination copies the
#   payload no earlier than its second edge after the edge at which the first synchronizer flop
#   took the request, so a payload path within one destination period has settled with one
#   destination period to spare, which covers the clock latencies the bound leaves out. The
#   request and acknowledge levels take the period of the clock that samples them, which keeps
#   the crossing latency of the cell's header. The bound follows either clock at any ratio: the
#   APB request's payload and request (captured on clk_i) take one clk_i period, the response's
#   (captured on pclk_i) one pclk_i period, and each acknowledge one period of its source
#   clock. (syn/constraints.sdc binds every crossing path to one clk_i period, 2 ns, which at
#   the sign-off clocks is tighter than this for the paths captured on pclk_i.)
# - no hold check on those paths: there is no edge pair to check hold against, the payload is
#   held by the protocol and the synchronizer resolves a level that changes at its edge.
# The synchronizer flops themselves (u_sync_*/sync_q) are candidates for the library's
# synchronizer cells or a don't-touch attribute in the SoC flow.
# Every collection below must be non-empty: the file prints an error and exits the tool (exit 1)
# if a clock, the instance path, a pin or a crossing cell's registers are not found, instead of
# constraining nothing.

# ---- Set for the SoC ----------------------------------------------------------------------
set L2C_INST u_l2c                   ;# path of the axl_l2c instance (levels joined by / or .)
set L2C_CORE_CLOCK l2c_clk           ;# SoC clock on clk_i
set L2C_APB_CLOCK apb_clk            ;# SoC clock on pclk_i
set L2C_AXI_IN_SHARE 0.2             ;# share of the clk_i period before an AXI input
set L2C_AXI_OUT_SHARE 0.2            ;# share of the clk_i period after an AXI or irq output
set L2C_APB_IN_SHARE 0.2             ;# share of the pclk_i period before an APB input
set L2C_APB_OUT_SHARE 0.2            ;# share of the pclk_i period after an APB output
set L2C_IN_MIN_PS 32.0               ;# earliest change after the clock edge at an input (ps)
set L2C_OUT_MIN_PS -35.0             ;# minus the receiving flop's hold at an output (ps)
set L2C_PS 1.0                       ;# one ps in the libraries' time unit (0.001 for ns)
# 1: the instance is a hierarchy level of the SoC netlist, with pins L2C_INST/<port> (the pin
# commands below need them). 0: synthesis flattened it into the SoC netlist and it has no pins;
# the I/O delays, the resets' false path and the test-mode case analysis are then not set here
# (the file says so) and belong on the SoC's nets that drive those ports.
set L2C_HIER_PINS 1
set L2C_PIN_SEP /                    ;# between L2C_INST and a port name in a pin's name
# -------------------------------------------------------------------------------------------

proc l2c_fail {msg} {
  puts stderr "Error: integration.sdc, instance $::L2C_INST: $msg"
  exit 1
}

proc l2c_need {what coll} {
  if {[llength $coll] == 0} {
    l2c_fail "no $what found"
  }
  return $coll
}

# Pins of the instance whose port names match one of the patterns.
proc l2c_pins {what patterns} {
  set pins {}
  foreach p $patterns {
    set pins [concat $pins [get_pins -quiet "$::L2C_INST$::L2C_PIN_SEP$p"]]
  }
  return [l2c_need $what $pins]
}

# Regular expression of the full names of the cells under the instance path followed by the
# levels given, each level boundary written / or . in the netlist, in any mix.
proc l2c_under_re {levels} {
  set parts {}
  foreach level [concat [split $::L2C_INST {/.}] $levels] {
    lappend parts [regsub -all {[][\\.*+?(){}|^$]} $level {\\&}]
  }
  return "^[join $parts {[./]}]\[./\]"
}

# Edge-triggered registers clocked by clk under the instance path and the levels given.
proc l2c_regs {what clk levels} {
  set re [l2c_under_re $levels]
  set regs {}
  foreach c [all_registers -cells -edge_triggered -clock $clk] {
    if {[regexp $re [get_full_name $c]]} {
      lappend regs $c
    }
  }
  return [l2c_need $what $regs]
}

set core_clk [l2c_need "clock $L2C_CORE_CLOCK" [get_clocks -quiet $L2C_CORE_CLOCK]]
set apb_clk [l2c_need "clock $L2C_APB_CLOCK" [get_clocks -quiet $L2C_APB_CLOCK]]
set core_period [get_property $core_clk period]
set apb_period [get_property $apb_clk period]

# ---- I/O budgets, resets and test mode (instance pins) --------------------------------------
if {$L2C_HIER_PINS} {
  set apb_in [l2c_pins "APB inputs" \
      {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
  set apb_out [l2c_pins "APB outputs" {prdata_o* pready_o pslverr_o}]
  set axi_in [l2c_pins "AXI inputs" {s_axi_*_i* m_axi_*_i*}]
  set axi_out [l2c_pins "AXI and interrupt outputs" {s_axi_*_o* m_axi_*_o* irq_*_o}]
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
  # The raw reset pins feed only the reset synchronizers' asynchronous first stage and their
  # test-mode bypass (reason in the header).
  set_false_path -through [l2c_pins "reset inputs" {rst_ni presetn_i}]
  # Functional timing: the scan test mode input is static and 0 in functional operation
  # (doc/integration.rst, "Test and DFT"); 0 selects the clock gates' functional enables and
  # the synchronized resets. The SoC's scan-mode constraints set it to 1 instead.
  set_case_analysis 0 [l2c_pins "test mode input" test_mode_i]
} else {
  puts "integration.sdc, instance $L2C_INST: no instance pins (L2C_HIER_PINS 0): I/O delays,\
      reset false paths and the test_mode_i case analysis are left to the SoC's nets"
}

# ---- Clock-domain crossing of the register block --------------------------------------------
# Each cell: its name, source clock, destination clock (u_regs/i_cdc_req takes the APB request
# into clk_i, u_regs/i_cdc_rsp takes the response back to pclk_i).
foreach {x src dst} [list i_cdc_req $apb_clk $core_clk i_cdc_rsp $core_clk $apb_clk] {
  set src_name [get_full_name $src]
  set dst_name [get_full_name $dst]
  set src_regs [l2c_regs "u_regs/$x registers on $src_name" $src [list u_regs $x]]
  set dst_regs [l2c_regs "u_regs/$x registers on $dst_name" $dst [list u_regs $x]]
  # Source to destination: the payload into the capture register, the request into u_sync_req.
  set to_dst [get_property $dst period]
  set_max_delay -ignore_clock_latency $to_dst -from $src -to $dst_regs
  set_max_delay -ignore_clock_latency $to_dst -from $src_regs -to $dst
  set_false_path -hold -from $src -to $dst_regs
  set_false_path -hold -from $src_regs -to $dst
  # Destination to source: the acknowledge into u_sync_ack.
  set to_src [get_property $src period]
  set_max_delay -ignore_clock_latency $to_src -from $dst -to $src_regs
  set_max_delay -ignore_clock_latency $to_src -from $dst_regs -to $src
  set_false_path -hold -from $dst -to $src_regs
  set_false_path -hold -from $dst_regs -to $src
}
