# Timing constraints of Axial-L2C on ASAP7 (times in ps, capacitance in fF), for the top level
# axl_l2c and for every unit synthesized on its own under syn/wrap/.
#
# Clocks: clk_i, the cache clock, at 500 MHz; pclk_i, the APB clock, at 100 MHz, where the
# design has that port (the top level and the register block).
#
# Ports: every input and output has a maximum (setup) and a minimum (hold) delay. A port of the
# APB interface is timed against pclk_i, every other port against clk_i. The maximum delay gives
# the logic outside the port a share of the period: the launching side's clock-to-output and
# output logic for an input, the receiving side's input logic and setup for an output. There are
# two kinds of port:
# - the top level's own interfaces (AXI subordinate and manager channels, APB, interrupts), whose
#   other side is the SoC: SOC_SHARE (20%) outside each port, the budget that the block is
#   signed off with and that syn/integration.sdc gives the SoC;
# - the ports of a unit synthesized on its own that face another unit of the block: UNIT_SHARE
#   (50%) outside each port, so that the launching unit's output delay and the receiving unit's
#   input delay add up to the period and a path between two units, each laid out on its own,
#   fits one cycle when both units meet their constraints. A path from such an input straight
#   to such an output has no time left inside the unit and fails: the budgets allow no
#   combinational path through a unit between two other units.
# Where a unit has a combinational path from such an input to such an output (a ready that
# depends on the valid or the payload of the same or another channel), the ports of that path
# and the ports of the units on their other side take other shares that still add up to the
# period across each boundary: AXL_PORT_SHARES of the flow configuration lists "pattern=share"
# entries for unit-to-unit ports (each pattern must match a port, a port may match one entry
# only, and no entry may name a top-level interface port). The crossbar and the memory-side
# manager have such paths (30% outside each of their ports; 40% of the period inside); their
# neighbours take 70% on the other side (the launching unit's logic before its output, the
# receiving unit's logic after its input, 30% each), so that the whole path through three
# units fits one period.
# AXL_SOC_PORTS (from the flow configuration, syn/units/<unit>.mk or syn/top/*.mk) names the
# top-level interface ports of the design: "all" (the whole top level, every port), "none" (a
# unit with no such port), or a list of glob patterns of port names, each of which must match
# at least one port (the file stops with an error otherwise, and when the variable is not set).
# The APB ports are always top-level ports. A path from an input straight to an output keeps
# 1 - (input share + output share) of the period for the design's own logic.
# Minimum delays, for the hold checks at the fast corner (ASAP7 RVT FF Liberty):
# - inputs: IN_MIN_DELAY, the least clock-to-output of a flop (DFFHQNx1_ASAP7_75t_R, CLK to QN,
#   32.2 ps falling at the smallest slew and load; DFFASRHQNx1_ASAP7_75t_R, the asynchronously
#   reset flop, 36.5 ps). Every input is launched by a flop of the SoC or of a neighbouring unit
#   on the same clock edge, so it changes no earlier than that flop's output; wire and logic
#   after the flop are not counted.
# - outputs: OUT_MIN_DELAY, minus the hold time of a receiving flop (DFFASRHQNx1_ASAP7_75t_R, D
#   to CLK, 34.6 ps, the largest entry of its hold table; DFFHQNx1_ASAP7_75t_R 31.7 ps): an
#   output must not change before that long after the clock edge, with no credit for wire or
#   logic on the receiving side.
# Clock latency: every port delay is given with -reference_pin, the clock pin of one flip-flop
# of the port's clock inside the design (axl_ref_pin below), so that the delay counts from that
# clock's arrival at a leaf of the design's clock tree rather than from the ideal edge at the
# clock port. The flop on the other side of a port, in the SoC or in the neighbouring unit,
# hangs on a clock tree balanced with this one; after clock-tree synthesis its edge comes about
# as late as this leaf's, and the port's setup and hold checks see the same latency on both
# sides (skew between the two trees is not modelled). Before clock-tree synthesis the clocks
# are ideal and the reference adds nothing.
#
# Exceptions: the two clocks are asynchronous (no phase relation). Every signal between the
# domains passes the cells of rtl/common: the register block's two axl_cdc_handshake crossings
# (APB request into the core domain, response back), whose request and acknowledge levels cross
# through axl_sync; the resets enter through axl_rst_sync from their ports, which are not
# crossings. The crossing paths are therefore of two kinds, and both take the exceptions below,
# written per pair of clocks so that they bind every crossing path of either direction (syn/sta.tcl
# lists the endpoints it finds between the clocks, which should be only these two kinds):
# - a handshake's payload, from the source's held data register to the destination's output
#   register: the source registers the payload and raises the request at one source edge; the
#   destination copies the payload only after the request has passed the two synchronizer
#   stages, at least one destination period after the request reached the first stage (one core
#   period, 2 ns, when the core side is the destination). A payload path longer than
#   CDC_MAX_DELAY could be copied while it still settles.
# - a request or acknowledge level into a synchronizer's first stage: the same bound keeps the
#   level from arriving after the payload it announces has been copied, and keeps the crossing
#   latency of the cell's header.
# The bound is a data-path delay from the launching edge: clock latency is left out
# (-ignore_clock_latency, OpenSTA's form of a datapath-only maximum delay), since the clocks'
# edges have no relation to subtract.
#
# Gated clocks: the storage register groups (rtl/common/axl_cg_reg.sv and the word registers of
# the two-port RAM's flop form) are clocked through axl_clk_gate, which synthesis maps onto the
# platform's integrated clock gate (ICGx1, a latch_posedge_precontrol cell). The SDC declares no
# clock on a gate output: core_clk propagates through the gate's CLK to GCLK arc, so the gated
# flops are timed as core_clk registers (ideal clock before clock-tree synthesis; the layout flow
# then propagates the clock, with the gate's delay inside the tree that it balances). The gate's
# enable setup and hold checks to the rising edge come from the Liberty cell, which OpenSTA
# reports as clock gating-check endpoints (about 52 ps setup at the slow corner); no
# set_clock_gating_check is given, since it would only repeat or loosen the cell's own figures.

set CORE_PERIOD 2000.0
set APB_PERIOD 10000.0
set SOC_SHARE 0.2
set UNIT_SHARE 0.5
set IN_MIN_DELAY 32.0
set OUT_MIN_DELAY -35.0
set OUT_LOAD_FF 4.0
set DRIVE_CELL BUFx2_ASAP7_75t_R
set CDC_MAX_DELAY $CORE_PERIOD

create_clock -name core_clk -period $CORE_PERIOD [get_ports clk_i]

# Reference pin of a clock's port delays ("Clock latency" above): the clock pin of the first
# flip-flop of that clock by name. The flow writes the pin into the SDC of every later stage.
proc axl_ref_pin {clk} {
  set pins {}
  foreach pin [all_registers -edge_triggered -clock [get_clocks $clk] -clock_pins] {
    if {[string match -nocase "DFF*" [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend pins [get_full_name $pin]
    }
  }
  if {[llength $pins] == 0} {
    error "constraints.sdc: no flip-flop of clock $clk for the port delays' reference pin"
  }
  return [get_pins [lindex [lsort $pins] 0]]
}
set core_ref [axl_ref_pin core_clk]

set apb_in_names {presetn_i psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}
set apb_out_names {prdata_o* pready_o pslverr_o}
set apb_in [get_ports -quiet $apb_in_names]
set apb_out [get_ports -quiet $apb_out_names]
set has_apb [expr {[llength [get_ports -quiet pclk_i]] > 0}]

set core_in [all_inputs -no_clocks]
set core_out [all_outputs]
if {$has_apb} {
  create_clock -name apb_clk -period $APB_PERIOD [get_ports pclk_i]
  set apb_ref [axl_ref_pin apb_clk]
  # Setup of every crossing path: at most one core period of data path (reason above).
  set_max_delay -ignore_clock_latency $CDC_MAX_DELAY -from [get_clocks core_clk] \
      -to [get_clocks apb_clk]
  set_max_delay -ignore_clock_latency $CDC_MAX_DELAY -from [get_clocks apb_clk] \
      -to [get_clocks core_clk]
  # No hold check between the clocks: with no phase relation, an edge pair to check hold against
  # does not exist. The synchronizer resolves a level that changes at its sampling edge, and the
  # payload is held from before the request until after the acknowledge.
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks apb_clk]
  set_false_path -hold -from [get_clocks apb_clk] -to [get_clocks core_clk]
  set core_in [delete_from_list $core_in $apb_in]
  set core_out [delete_from_list $core_out $apb_out]
  set_input_delay -clock apb_clk -reference_pin $apb_ref -max \
      [expr {$SOC_SHARE * $APB_PERIOD}] $apb_in
  set_input_delay -clock apb_clk -reference_pin $apb_ref -min $IN_MIN_DELAY $apb_in
  set_output_delay -clock apb_clk -reference_pin $apb_ref -max \
      [expr {$SOC_SHARE * $APB_PERIOD}] $apb_out
  set_output_delay -clock apb_clk -reference_pin $apb_ref -min $OUT_MIN_DELAY $apb_out
}

# Split the core-clock ports into top-level interface ports and unit-to-unit ports by name.
if {![info exists ::env(AXL_SOC_PORTS)] || [string trim $::env(AXL_SOC_PORTS)] eq ""} {
  error "constraints.sdc: AXL_SOC_PORTS is not set (all, none or a list of port patterns)"
}
set soc_spec [string trim $::env(AXL_SOC_PORTS)]
set soc_in {}
set soc_out {}
set unit_in {}
set unit_out {}
if {$soc_spec eq "all"} {
  set soc_in $core_in
  set soc_out $core_out
} else {
  set patterns {}
  if {$soc_spec ne "none"} {
    set patterns $soc_spec
  }
  set matched [dict create]
  foreach pattern $patterns {
    dict set matched $pattern 0
  }
  foreach {ports soc_var unit_var} [list $core_in soc_in unit_in $core_out soc_out unit_out] {
    foreach port $ports {
      set name [get_full_name $port]
      set is_soc 0
      foreach pattern $patterns {
        if {[string match $pattern $name]} {
          dict incr matched $pattern
          set is_soc 1
        }
      }
      if {$is_soc} {
        lappend $soc_var $port
      } else {
        lappend $unit_var $port
      }
    }
  }
  dict for {pattern count} $matched {
    if {$count == 0} {
      error "constraints.sdc: AXL_SOC_PORTS pattern '$pattern' matches no input or output"
    }
  }
}

# Shares of the unit-to-unit ports: UNIT_SHARE unless an entry of AXL_PORT_SHARES names the port.
set share_spec {}
if {[info exists ::env(AXL_PORT_SHARES)]} {
  set share_spec [string trim $::env(AXL_PORT_SHARES)]
}
set share_of [dict create]
set share_hits [dict create]
foreach entry $share_spec {
  if {![regexp {^([^=]+)=(0\.[0-9]+)$} $entry -> pattern share]} {
    error "constraints.sdc: AXL_PORT_SHARES entry '$entry' is not pattern=share"
  }
  dict set share_of $pattern $share
  dict set share_hits $pattern 0
}
foreach port [concat $soc_in $soc_out] {
  set name [get_full_name $port]
  dict for {pattern share} $share_of {
    if {[string match $pattern $name]} {
      error "constraints.sdc: AXL_PORT_SHARES '$pattern' names top-level port $name"
    }
  }
}
foreach {ports dir} [list $unit_in input $unit_out output] {
  set by_share [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    set share $UNIT_SHARE
    set hit ""
    dict for {pattern s} $share_of {
      if {[string match $pattern $name]} {
        if {$hit ne ""} {
          error "constraints.sdc: port $name matches AXL_PORT_SHARES '$hit' and '$pattern'"
        }
        set hit $pattern
        set share $s
        dict incr share_hits $pattern
      }
    }
    dict lappend by_share $share $port
  }
  dict for {share group} $by_share {
    set_${dir}_delay -clock core_clk -reference_pin $core_ref -max \
        [expr {$share * $CORE_PERIOD}] $group
  }
}
dict for {pattern count} $share_hits {
  if {$count == 0} {
    error "constraints.sdc: AXL_PORT_SHARES pattern '$pattern' matches no input or output"
  }
}
if {[llength $soc_in] > 0} {
  set_input_delay -clock core_clk -reference_pin $core_ref -max \
      [expr {$SOC_SHARE * $CORE_PERIOD}] $soc_in
}
if {[llength $soc_out] > 0} {
  set_output_delay -clock core_clk -reference_pin $core_ref -max \
      [expr {$SOC_SHARE * $CORE_PERIOD}] $soc_out
}
set_input_delay -clock core_clk -reference_pin $core_ref -min $IN_MIN_DELAY $core_in
set_output_delay -clock core_clk -reference_pin $core_ref -min $OUT_MIN_DELAY $core_out

# Scan test mode: these constraints time the functional mode only. test_mode_i is static
# (doc/integration.rst, "Test and DFT"); held at 0 it selects the clock gates' functional enables
# and the synchronized resets, so the test-mode paths (the gates' test enables, the reset
# synchronizers' bypass) are not timed here. The scan-mode constraints belong to the SoC's DFT
# flow. The units synthesized on their own have the port as well.
set test_mode [get_ports -quiet test_mode_i]
if {[llength $test_mode] > 0} {
  set_case_analysis 0 $test_mode
}

set_driving_cell -lib_cell $DRIVE_CELL -pin Y [all_inputs -no_clocks]
set_load $OUT_LOAD_FF [all_outputs]
