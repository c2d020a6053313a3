# OpenSTA on a synthesized netlist, before placement: ideal clocks, no wire delay. Recovery and
# removal checks are off because the reset nets have no buffer tree before placement.
# Environment: AXL_STA_NETLIST, AXL_STA_TOP, AXL_STA_LIBS (Liberty files of one corner),
# AXL_STA_SDC, AXL_STA_MODE (setup: max paths; hold: min paths), AXL_STA_SUMMARY (key=value
# lines for syn/synth_unit.sh), AXL_STA_PATHS (optional named paths, below), AXL_STA_UNITS
# (optional per-unit figures, below). The full reports go to standard output.

foreach lib $::env(AXL_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(AXL_STA_NETLIST)
link_design $::env(AXL_STA_TOP)
read_sdc $::env(AXL_STA_SDC)
set sta_recovery_removal_checks_enabled 0

set mode $::env(AXL_STA_MODE)
if {$mode eq "setup"} {
  set delay max
} elseif {$mode eq "hold"} {
  set delay min
} else {
  error "AXL_STA_MODE must be setup or hold, not $mode"
}

# Picoseconds from the API's seconds.
proc ps {t} {
  return [format %.1f [expr {$t * 1e12}]]
}

# Register or port name of a path end: the pin and Yosys's cell-type suffix are dropped.
proc point_name {pin} {
  set name [get_full_name $pin]
  regsub {/[A-Za-z_0-9]+$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  return $name
}

# A path's pins, from its endpoint back to its source (a clock port for a register).
proc path_pins {path_end} {
  return [[$path_end path] pins]
}

# Cells on a path after its startpoint: all of them, and those that are not a buffer or an
# inverter.
proc path_levels {path_end} {
  set pins [path_pins $path_end]
  set start [get_property $path_end startpoint]
  set start_inst ""
  if {![$start is_top_level_port]} {
    set start_inst [get_full_name [$start instance]]
  }
  set cells 0
  set logic 0
  foreach pin $pins {
    if {[$pin is_top_level_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set inst [$pin instance]
    if {[get_full_name $inst] eq $start_inst} {
      continue
    }
    incr cells
    if {![regexp {^(BUF|INV|HB)} [get_property $inst ref_name]]} {
      incr logic
    }
  }
  return [list $cells $logic]
}

set summary [open $::env(AXL_STA_SUMMARY) w]

# Worst path, worst register-to-register path, and their figures.
proc describe {summary prefix path_ends} {
  if {[llength $path_ends] == 0} {
    puts $summary "${prefix}_slack=none"
    return
  }
  set pe [lindex $path_ends 0]
  lassign [path_levels $pe] cells logic
  puts $summary "${prefix}_slack=[ps [$pe slack]]"
  puts $summary "${prefix}_arrival=[ps [$pe data_arrival_time]]"
  puts $summary "${prefix}_start=[point_name [get_property $pe startpoint]]"
  puts $summary "${prefix}_end=[point_name [get_property $pe endpoint]]"
  puts $summary "${prefix}_cells=$cells"
  puts $summary "${prefix}_logic=$logic"
}

set fields {fanout cap slew net}
puts "=== Worst $mode path"
report_checks -path_delay $delay -group_path_count 1 -fields $fields -digits 1
describe $summary worst [find_timing_paths -path_delay $delay -group_path_count 1 \
    -sort_by_slack]

set regs_ck [all_registers -edge_triggered -clock_pins]
set regs_d [all_registers -edge_triggered -data_pins]
puts "=== Worst register-to-register $mode path"
report_checks -path_delay $delay -from $regs_ck -to $regs_d -group_path_count 1 \
    -fields $fields -digits 1
describe $summary reg [find_timing_paths -path_delay $delay -from $regs_ck -to $regs_d \
    -group_path_count 1 -sort_by_slack]

# Named paths of the unit (AXL_STA_PATHS, optional): label:from:to, where from and to are
# get_pins patterns, "regs" (every register clock pin, from), "macros" (the clock pins of every
# macro as from, their other input pins as to) or "-" (no restriction). A pattern that matches
# no pin stops the run.
proc pins_of {pattern what} {
  if {$pattern eq "regs"} {
    return [all_registers -edge_triggered -clock_pins]
  }
  if {$pattern eq "macros"} {
    set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]
    if {[llength $macros] == 0} {
      error "AXL_STA_PATHS: $what pattern macros matches no macro"
    }
    # The macros' clock pins are clk (one port) or rclk and wclk (one read, one write port).
    if {$what eq "from"} {
      return [get_pins -quiet -of_objects $macros -filter "lib_pin_name =~ *clk"]
    }
    return [get_pins -quiet -of_objects $macros \
        -filter "direction == input && lib_pin_name !~ *clk"]
  }
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    error "AXL_STA_PATHS: $what pattern $pattern matches no pin"
  }
  return $pins
}

if {[info exists ::env(AXL_STA_PATHS)]} {
  foreach spec $::env(AXL_STA_PATHS) {
    lassign [split $spec :] label from to
    set sel [list -path_delay $delay -group_path_count 1]
    if {$from ne "-"} {
      lappend sel -from [pins_of $from from]
    }
    if {$to ne "-"} {
      lappend sel -to [pins_of $to to]
    }
    puts "=== Named $mode path $label: from $from to $to"
    report_checks {*}$sel -fields $fields -digits 1
    describe $summary path_$label [find_timing_paths {*}$sel -sort_by_slack]
  }
}

# Every failing endpoint, worst first.
set failing [find_timing_paths -path_delay $delay -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
puts $summary "failing_endpoints=[llength $failing]"
puts "=== Failing endpoints ([llength $failing])"
report_checks -path_delay $delay -group_path_count 100000 -endpoint_path_count 1 \
    -slack_max 0 -format end -digits 1

# Worst path into each group of endpoints, a group being one register, bus or macro pin with
# its bit and generate indexes dropped: one line per group, worst first, the first 40 groups
# of the 20,000 worst endpoints.
puts "=== Worst path per endpoint group: slack, levels (logic/cells), endpoint group <- start"
set seen [dict create]
foreach pe [find_timing_paths -path_delay $delay -group_path_count 20000 -endpoint_path_count 1 \
    -sort_by_slack] {
  regsub -all {\[[0-9]+\]} [point_name [get_property $pe endpoint]] {[*]} group
  if {[dict exists $seen $group]} {
    continue
  }
  dict set seen $group 1
  lassign [path_levels $pe] cells logic
  puts [format "%9s %7s  %s <- %s" [ps [$pe slack]] "$logic/$cells" $group \
      [point_name [get_property $pe startpoint]]]
  if {[dict size $seen] >= 40} {
    break
  }
}

# Clock-domain crossings (a design with apb_clk): the worst path into each endpoint group of
# the paths launched by one clock and captured by the other, both ways. These are the paths
# that the crossing constraints of the SDC bind (datapath-only maximum delay for setup, no hold
# check); each endpoint group should be a synchronizer's first stage or a handshake's
# destination payload register of rtl/common.
if {[llength [get_clocks -quiet apb_clk]] > 0} {
  set cdc_count 0
  foreach {from to} {core_clk apb_clk apb_clk core_clk} {
    puts "=== Clock-domain crossing $mode paths $from -> $to: slack, endpoint group <- start"
    set seen [dict create]
    foreach pe [find_timing_paths -path_delay $delay -from [get_clocks $from] \
        -to [get_clocks $to] -group_path_count 10000 -endpoint_path_count 1 -sort_by_slack] {
      incr cdc_count
      regsub -all {\[[0-9]+\]} [point_name [get_property $pe endpoint]] {[*]} group
      if {[dict exists $seen $group]} {
        continue
      }
      dict set seen $group 1
      puts [format "%9s  %s <- %s" [ps [$pe slack]] $group \
          [point_name [get_property $pe startpoint]]]
    }
  }
  puts $summary "cdc_endpoints=$cdc_count"
}

# Endpoints for a per-unit table (AXL_STA_UNITS, optional: the file to write): the worst path
# into each of the 50,000 worst endpoints of each path group, merged by slack, one line each,
# "slack endpoint startpoint" (names without escapes), and a last line "bound <slack>", the
# slack of the last one. syn/synth_unit.sh groups them by unit; an endpoint not in the file has
# a slack above that of the 50,000th line.
if {[info exists ::env(AXL_STA_UNITS)] && $::env(AXL_STA_UNITS) ne ""} {
  set units_file [open $::env(AXL_STA_UNITS) w]
  set bound none
  foreach pe [find_timing_paths -path_delay $delay -group_path_count 50000 \
      -endpoint_path_count 1 -sort_by_slack] {
    set end_name [point_name [get_property $pe endpoint]]
    set start_name [point_name [get_property $pe startpoint]]
    regsub -all {\\} $end_name {} end_name
    regsub -all {\\} $start_name {} start_name
    set bound [ps [$pe slack]]
    puts $units_file "$bound $end_name $start_name"
  }
  puts $units_file "bound $bound"
  close $units_file
}

if {$mode eq "setup"} {
  puts $summary "tns=[format %.1f [total_negative_slack -max]]"
  puts $summary "wns=[format %.1f [worst_slack -max]]"
  report_tns
  report_wns
} else {
  puts $summary "tns=[format %.1f [total_negative_slack -min]]"
  puts $summary "wns=[format %.1f [worst_slack -min]]"
}

puts "=== Constraint check"
check_setup -verbose
close $summary
