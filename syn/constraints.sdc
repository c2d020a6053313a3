# Timing constraints of Axial-L2C on ASAP7 (times in ps, capacitance in fF), for the top level
# axl_l2c and for every unit synthesized on its own under syn/wrap/.
#
# Clocks: clk_i, the cache clock, at 500 MHz; pclk_i, the APB clock, at 100 MHz, where the
# design has that port (the top level and the register block).
#
# Ports: every input and output has a delay. A port of the APB interface is timed against
# pclk_i, every other port against clk_i. The delay gives the logic outside the port a fixed
# share of the period (IO_SHARE): the launching unit's clock-to-output and output logic for an
# input, the receiving unit's input logic and setup for an output. A path from an input straight
# to an output thus keeps 1 - 2 * IO_SHARE of the period for the unit's own logic.
# Inputs are driven by a BUFx2 cell; outputs carry OUT_LOAD_FF, about four gate inputs.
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
set IO_SHARE 0.2
set OUT_LOAD_FF 4.0
set DRIVE_CELL BUFx2_ASAP7_75t_R
set CDC_MAX_DELAY $CORE_PERIOD

create_clock -name core_clk -period $CORE_PERIOD [get_ports clk_i]

set apb_in_names {presetn_i psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}
set apb_out_names {prdata_o* pready_o pslverr_o}
set apb_in [get_ports -quiet $apb_in_names]
set apb_out [get_ports -quiet $apb_out_names]
set has_apb [expr {[llength [get_ports -quiet pclk_i]] > 0}]

set core_in [all_inputs -no_clocks]
set core_out [all_outputs]
if {$has_apb} {
  create_clock -name apb_clk -period $APB_PERIOD [get_ports pclk_i]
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
  set_input_delay -clock apb_clk [expr {$IO_SHARE * $APB_PERIOD}] $apb_in
  set_output_delay -clock apb_clk [expr {$IO_SHARE * $APB_PERIOD}] $apb_out
}

set_input_delay -clock core_clk [expr {$IO_SHARE * $CORE_PERIOD}] $core_in
set_output_delay -clock core_clk [expr {$IO_SHARE * $CORE_PERIOD}] $core_out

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
