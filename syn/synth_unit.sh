#!/usr/bin/env bash
# Synthesis and static timing on ASAP7: the stock OpenROAD flow's synthesis step on each flow
# configuration named (a unit of syn/units/, or a configuration of the whole top level in
# syn/top/ with -d syn/top), then OpenSTA with syn/sta.tcl for setup at the slow corner and hold
# at the fast corner. Writes OUT/<name>/ (flow work folder, sta_setup.rpt, sta_hold.rpt,
# summary.txt) and OUT/table.txt, and prints the table. A configuration that keeps hierarchy
# (SYNTH_HIERARCHICAL = 1) also gets OUT/<name>/local_figures.txt (each module's own figures
# from the flow's statistics) and OUT/<name>/units.txt, one row per unit of its top level,
# added to the table.
# Exit status 1 when a step fails or leaves no figure, or when a design has negative setup slack.
#
# Usage: syn/synth_unit.sh [-d DIR] [-o OUT] [-j PARALLEL] [-k] [-t] NAME...
#   NAME: a file DIR/NAME.mk (DIR: syn/units by default).
#   -k: keep a finished synthesis in OUT/<name>/work and run only the timing and the tables.
#   -t: no run, only the table of the results already in OUT.
# Environment: FLOW_HOME (the flow), NUM_CORES (threads per flow run, default 2),
# SYNTH_TIMEOUT (seconds of synthesis per design, default 2400), STA_TIMEOUT (seconds per
# OpenSTA or statistics run, default 1200).
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=build/synth
cfg_dir=syn/units
jobs=2
table_only=0
keep=0
while getopts "d:o:j:kt" opt; do
  case $opt in
    d) cfg_dir=$OPTARG ;;
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    k) keep=1 ;;
    t) table_only=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || { echo "usage: $0 [-d DIR] [-o OUT] [-j PARALLEL] [-k] [-t] NAME..." >&2; exit 2; }
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] \
  || { echo "ERROR: FLOW_HOME does not name the OpenROAD flow" >&2; exit 1; }
for tool in yosys openroad sta awk; do
  command -v $tool > /dev/null || { echo "ERROR: $tool not found on PATH" >&2; exit 1; }
done
cd "$root" || exit 1
# A make that calls this script must not hand its jobs, flags or level to the flow's make.
unset MAKEFLAGS MFLAGS MAKELEVEL
mkdir -p "$out"
out=$(cd "$out" && pwd)
export NUM_CORES=${NUM_CORES:-2}
timeout_s=${SYNTH_TIMEOUT:-2400}
sta_timeout_s=${STA_TIMEOUT:-1200}

flow_var() {  # unit, work folder, variable[, make arguments...]: a variable of the flow's setup
  local unit=$1 work=$2 name=$3
  shift 3
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/$cfg_dir/$unit.mk" WORK_HOME="$work" \
    "$@" "print-$name" 2> /dev/null | sed -n "s/^$name: //p"
}

var() {  # key, summary file: the value of key=value
  sed -n "s/^$1=//p" "$2" | head -1
}

macro_area() {  # synthesis statistics: area of the macros from their Liberty files
  local count name lib total=0
  while read -r count name; do
    lib=$FLOW_HOME/platforms/asap7/lib/NLDM/$name.lib
    total=$(awk -v n="$count" -v t="$total" \
      '/^ *area *:/ {gsub(/[;:]/, " "); print t + n * $2; exit}' "$lib")
  done < <(awk '$3 ~ /^fake(ram|regfile)/ {print $1, $3}' "$1")
  echo "$total"
}

# Local figures of each module of the flow's statistics (synth_stat.txt of a run that keeps
# hierarchy: one section per module, its own cells only): one line per module, "module cells
# flops macros area macro_area". The area is the section's chip area; the macro area is counted
# from each macro's Liberty area.
local_figures() {  # synth_stat.txt
  local lib
  for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib; do
    echo "$(basename "$lib" .lib) $(awk '/^ *area *:/ {gsub(/[;:]/, " "); print $2; exit}' "$lib")"
  done | awk -v stat="$1" '
    FILENAME != stat { lib_area[$1] = $2; next }
    /^=== / { mod = $2; gsub(/\\/, "", mod); types = 0; if (mod == "design") mod = ""; next }
    mod == "" { next }
    NF == 3 && $3 == "cells" { cells[mod] = $1; types = 1; next }
    types && NF == 3 {
      if ($3 ~ /^(DFF|SDF)/) flops[mod] += $1
      if ($3 ~ /^fake(ram|regfile)/) { macros[mod] += $1; marea[mod] += $1 * lib_area[$3] }
      next
    }
    types { types = 0 }
    /Chip area for module/ { area[mod] = $NF }
    END { for (m in cells) print m, cells[m], flops[m] + 0, macros[m] + 0, area[m], marea[m] + 0 }
  ' - "$1"
}

# Per-unit table of a hierarchical run. A unit is a module's instance path (the part of its
# name after the top level's name, gen_port[0].u_fe.u_rob) up to its first component named u_*
# (gen_port[0].u_fe, gen_bank[1].u_bank, u_xbar, u_regs, ...): the local figures of every
# module are summed per unit, and what the top module holds itself (the logic of modules below
# the keep size flattened into it, and the top's glue) is the row "(top level)". The timing
# columns group the endpoint lists of sta_setup_units.txt and sta_hold_units.txt the same way
# (a design port falls in "(top level)"). The lists hold up to 50,000 endpoints per path group,
# merged by slack: an endpoint not listed has a slack above that of the 50,000th line, which a
# unit without a listed endpoint shows as ">X" ("-" when the list is shorter, so complete).
# Fails when the statistics lack the top module.
units_table() {  # folder, synth_stat.txt, top
  local dir=$1 stat=$2 top=$3
  local_figures "$stat" > "$dir/local_figures.txt"
  grep -q "^$top " "$dir/local_figures.txt" || return 1
  awk -v top="$top" -v setup="$dir/sta_setup_units.txt" -v hold="$dir/sta_hold_units.txt" '
    function unit_of(name, first, n, parts, k, key) {
      first = name
      sub(/\/.*/, "", first)
      n = split(first, parts, ".")
      key = ""
      for (k = 1; k <= n; k++) {
        key = (key == "") ? parts[k] : key "." parts[k]
        if (parts[k] ~ /^u_/) return key
      }
      return "(top level)"
    }
    FILENAME == setup {
      if ($1 == "bound") next
      if (++sn == 50000) sb = $1
      u = unit_of($2)
      if (!(u in sw)) { sw[u] = $1; sp[u] = $3 " -> " $2 }
      if ($1 < 0) { st[u] += $1; sf[u]++ }
      next
    }
    FILENAME == hold {
      if ($1 == "bound") next
      if (++hn == 50000) hb = $1
      u = unit_of($2)
      if (!(u in hw)) hw[u] = $1
      next
    }
    {
      path = $1
      if (path == top) path = ""
      else if ((at = index(path, "$" top ".")) > 0) path = substr(path, at + length(top) + 2)
      u = unit_of(path)
      units[u] = 1
      uc[u] += $2; uf[u] += $3; un[u] += $4; ua[u] += $5; uma[u] += $6
      tc += $2; tf += $3; tn += $4; ta += $5; tma += $6
    }
    END {
      for (u in units) {
        printf "%-24s %8d %7d %4d %9.0f %9.0f %9s %10.1f %5d %8s  %s\n", u, uc[u], uf[u],
          un[u], ua[u] - uma[u], uma[u], (u in sw) ? sw[u] : (sb == "" ? "-" : ">" sb),
          st[u] + 0, sf[u] + 0, (u in hw) ? hw[u] : (hb == "" ? "-" : ">" hb),
          (u in sp) ? sp[u] : "-"
      }
      printf "total %d %d %d %.3f %.3f\n", tc, tf, tn, ta, tma > "/dev/stderr"
    }
  ' "$dir/sta_setup_units.txt" "$dir/sta_hold_units.txt" "$dir/local_figures.txt" \
    2> "$dir/units.total" | sort > "$dir/units.body" || return 1
  {
    printf '%-24s %8s %7s %4s %9s %9s %9s %10s %5s %8s  %s\n' unit cells flops mac \
      std_um2 mac_um2 wns_ps tns_ps fail hold_ps "worst setup path: start -> end"
    cat "$dir/units.body"
    awk '$1 == "total" {printf "%-24s %8d %7d %4d %9.0f %9.0f\n", "total", $2, $3, $4,
      $5 - $6, $6}' "$dir/units.total"
  } > "$dir/units.txt"
  awk '$1 == "total" {print "cells=" $2; print "flops=" $3; print "macros=" $4;
    print "area=" $5; print "macro_area=" $6}' "$dir/units.total" > "$dir/units.sum"
  rm -f "$dir/units.body" "$dir/units.total"
}

run_unit() {
  local unit=$1 dir=$out/$1
  local work=$dir/work sum=$dir/summary.txt
  if [ $keep -eq 0 ]; then
    rm -rf "$dir"
  fi
  mkdir -p "$dir"
  local nick top hier
  nick=$(flow_var "$unit" "$work" DESIGN_NICKNAME)
  top=$(flow_var "$unit" "$work" DESIGN_NAME)
  if [ -z "$nick" ] || [ -z "$top" ]; then
    echo "status=no design in $cfg_dir/$unit.mk" > "$sum"
    return 1
  fi
  hier=$(flow_var "$unit" "$work" SYNTH_HIERARCHICAL)
  local stat=$work/reports/asap7/$nick/base/synth_stat.txt
  local netlist=$work/results/asap7/$nick/base/1_2_yosys.v
  local start=$SECONDS synth_s
  if [ $keep -eq 1 ] && [ -s "$netlist" ] && [ -s "$stat" ]; then
    synth_s=$(var synth_seconds "$dir/synth_seconds.txt")
  else
    if ! timeout "$timeout_s" make -f "$FLOW_HOME/Makefile" \
        DESIGN_CONFIG="$root/$cfg_dir/$unit.mk" WORK_HOME="$work" synth > "$dir/flow.log" 2>&1; then
      echo "status=synthesis failed or timed out, see $dir/flow.log" > "$sum"
      return 1
    fi
    synth_s=$((SECONDS - start))
    echo "synth_seconds=$synth_s" > "$dir/synth_seconds.txt"
  fi
  if [ ! -s "$netlist" ] || [ ! -s "$stat" ]; then
    echo "status=no netlist or statistics after synthesis" > "$sum"
    return 1
  fi
  local corner mode libs paths soc_ports port_shares units_file="" rc=0
  paths=$(flow_var "$unit" "$work" AXL_STA_PATHS)
  soc_ports=$(flow_var "$unit" "$work" AXL_SOC_PORTS)
  port_shares=$(flow_var "$unit" "$work" AXL_PORT_SHARES)
  for corner in WC BC; do
    mode=setup
    [ $corner = BC ] && mode=hold
    [ "$hier" = 1 ] && units_file=$dir/sta_${mode}_units.txt
    libs=$(flow_var "$unit" "$work" LIB_FILES CORNER=$corner)
    AXL_STA_LIBS="$libs" AXL_STA_NETLIST="$netlist" AXL_STA_TOP="$top" \
      AXL_STA_SDC="$root/syn/constraints.sdc" AXL_STA_MODE=$mode \
      AXL_STA_SUMMARY="$dir/sta_$mode.txt" AXL_STA_PATHS="$paths" AXL_STA_UNITS="$units_file" \
      AXL_SOC_PORTS="$soc_ports" AXL_PORT_SHARES="$port_shares" \
      timeout "$sta_timeout_s" sta -no_init -exit "$root/syn/sta.tcl" > "$dir/sta_$mode.rpt" 2>&1 \
      || rc=1
    grep -q '^wns=' "$dir/sta_$mode.txt" 2> /dev/null || rc=1
  done
  if [ $rc -ne 0 ]; then
    echo "status=static timing failed, see $dir/sta_*.rpt" > "$sum"
    return 1
  fi
  if [ "$hier" = 1 ] && ! units_table "$dir" "$stat" "$top"; then
    echo "status=no top module $top in $stat" > "$sum"
    return 1
  fi
  {
    echo "status=ok"
    echo "synth_seconds=$synth_s"
    if [ "$hier" = 1 ]; then
      cat "$dir/units.sum"
    else
      echo "cells=$(awk '/ cells$/ {print $1; exit}' "$stat")"
      echo "flops=$(awk '$3 ~ /^(DFF|SDF)/ {n += $1} END {print n + 0}' "$stat")"
      echo "area=$(sed -n "s/^ *Chip area for module .*: //p" "$stat" | tail -1)"
      echo "macros=$(awk '$3 ~ /^fake(ram|regfile)/ {n += $1} END {print n + 0}' "$stat")"
      echo "macro_area=$(macro_area "$stat")"
    fi
    sed 's/^/setup_/' "$dir/sta_setup.txt"
    sed 's/^/hold_/' "$dir/sta_hold.txt"
  } > "$sum"
}

# Run the units, at most $jobs at a time.
for unit in "$@"; do
  [ -f "$cfg_dir/$unit.mk" ] || { echo "ERROR: no $cfg_dir/$unit.mk" >&2; exit 1; }
done
if [ $table_only -eq 0 ]; then
  for unit in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    echo "synthesis of $unit: $out/$unit"
    run_unit "$unit" &
  done
  wait
fi

status=0
{
  printf '%-8s %7s %6s %3s %8s %8s %7s %9s %4s %6s %7s %6s  %s\n' unit cells flops mac \
    std_um2 mac_um2 wns_ps tns_ps fail levels reg_ps hold_ps "worst setup path: start -> end"
  for unit in "$@"; do
    s=$out/$unit/summary.txt
    if [ ! -f "$s" ]; then
      printf '%-8s FAILED: no result in %s\n' "$unit" "$out/$unit"
      status=1
      continue
    fi
    if [ "$(var status "$s")" != ok ]; then
      printf '%-8s FAILED: %s\n' "$unit" "$(var status "$s")"
      status=1
      continue
    fi
    wns=$(var setup_wns "$s")
    awk -v w="$wns" 'BEGIN {exit !(w < 0)}' && status=1
    area=$(var area "$s")
    marea=$(var macro_area "$s")
    printf '%-8s %7s %6s %3s %8.0f %8.0f %7s %9s %4s %6s %7s %6s  %s -> %s\n' "$unit" \
      "$(var cells "$s")" "$(var flops "$s")" "$(var macros "$s")" \
      "$(awk -v a="$area" -v m="$marea" 'BEGIN {print a - m}')" "$marea" "$wns" \
      "$(var setup_tns "$s")" "$(var setup_failing_endpoints "$s")" \
      "$(var setup_worst_logic "$s")/$(var setup_worst_cells "$s")" \
      "$(var setup_reg_slack "$s")" "$(var hold_wns "$s")" \
      "$(var setup_worst_start "$s")" "$(var setup_worst_end "$s")"
  done
  for unit in "$@"; do
    if [ -f "$out/$unit/units.txt" ] && [ "$(var status "$out/$unit/summary.txt")" = ok ]; then
      echo
      echo "$unit, per unit (cells and areas include submodules; a slack '>X': no endpoint"
      echo "of the unit among the listed ones, all above X; tns_ps and fail count those):"
      cat "$out/$unit/units.txt"
    fi
  done
} > "$out/table.txt"
cat "$out/table.txt"
exit $status
