# Static timing of one routed unit at one corner, and its routing check: OpenROAD on the flow's
# finished block (6_final.odb, its SDC and the parasitics that the flow extracted with OpenRCX,
# 6_final.spef), with the Liberty files of that corner only. Prints key=value lines:
# setup_ws, setup_tns, hold_ws, hold_tns (ps, propagated clocks); unrouted, the signal nets
# with two or more pins and no wire; cells, the standard cells other than the physical-only
# ones (tap, filler and decap cells), and macros. Run by syn/pnr/report.sh.
# Environment: AXL_PNR_LIBS (Liberty files, standard cells first, so that times are in ps),
# AXL_PNR_RESULTS (the flow's results folder of the unit).

foreach lib $::env(AXL_PNR_LIBS) {
  read_liberty $lib
}
set results $::env(AXL_PNR_RESULTS)
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# In the units of the first Liberty file read (ps).
puts "setup_ws=[sta::format_time [sta::worst_slack_cmd max] 1]"
puts "setup_tns=[sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts "hold_ws=[sta::format_time [sta::worst_slack_cmd min] 1]"
puts "hold_tns=[sta::format_time [sta::total_negative_slack_cmd min] 1]"

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted=$unrouted"

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } elseif {![$master isFiller] && ![string match {TAPCELL*} [$master getName]]
            && ![string match {DECAP*} [$master getName]]} {
    incr cells
  }
}
puts "cells=$cells"
puts "macros=$macros"
