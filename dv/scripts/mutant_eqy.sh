#!/usr/bin/env bash
# Equivalence proof of one mutant with eqy (doc/test_plan.rst, "Mutants").
# Usage: mutant_eqy.sh EQY_TEMPLATE CONFIG GOLD_ROOT GATE_ROOT OUT_DIR
# GOLD_ROOT holds the unmodified rtl/, GATE_ROOT the mutant's copy of rtl/, which must differ
# from it in exactly one file. The template (a .eqy
# file of dv/formal/) names the flat file lists @GOLD_F@ and @GATE_F@ and the parameters
# @PARAMS@ of configuration CONFIG (its CFG_<config> line of cfg.mk); this script writes them
# under OUT_DIR and runs eqy there. Prints PASS when eqy proved the designs equivalent and its
# log has a proof line for every partition it listed, else FAIL with the reason (a failed or
# unknown partition, an error or a time-out is never a pass).
# Environment: EQY_JOBS (default 2), EQY_TIMEOUT (seconds, default 3600).
set -u -o pipefail
tmpl=${1:?usage: mutant_eqy.sh EQY_TEMPLATE CONFIG GOLD_ROOT GATE_ROOT OUT_DIR}
cfg=${2:?}
gold=${3:?}
gate=${4:?}
out=${5:?}
jobs=${EQY_JOBS:-2}
limit=${EQY_TIMEOUT:-3600}
for tool in eqy yosys; do
  command -v $tool > /dev/null || { echo "FAIL $tool not found on PATH"; exit 1; }
done
[ -f "$tmpl" ] || { echo "FAIL template $tmpl not found"; exit 1; }
mkdir -p "$out" || { echo "FAIL cannot create $out"; exit 1; }
out=$(cd "$out" && pwd)

# flat_f ROOT LIST: the file list LIST (paths relative to ROOT, nested -f lists, // comments)
# with absolute paths, since eqy runs Yosys in its own folder.
flat_f() {
  local root=$1 f=$2 line
  [ -f "$root/$f" ] || { echo "ERROR: $root/$f not found" >&2; return 1; }
  while IFS= read -r line; do
    line=${line%%//*}
    line=$(echo $line)
    [ -z "$line" ] && continue
    case $line in
      +incdir+*) echo "+incdir+$root/${line#+incdir+}" ;;
      "-f "*) flat_f "$root" "${line#-f }" || return 1 ;;
      *) echo "$root/$line" ;;
    esac
  done < "$root/$f"
}
# The template may treat every module but those on the mutated path as a black box: that is
# sound only when the two trees differ in one file, the mutated one.
ndiff=$(diff -rq "$gold/rtl" "$gate/rtl" | tee "$out/diff.txt" | grep -c .)
[ "$ndiff" = 1 ] || { echo "FAIL the trees differ in $ndiff files, expected one ($out/diff.txt)"; exit 1; }
flat_f "$(cd "$gold" && pwd)" rtl/axl.f > "$out/gold.f" || { echo "FAIL gold file list"; exit 1; }
flat_f "$(cd "$gate" && pwd)" rtl/axl.f > "$out/gate.f" || { echo "FAIL gate file list"; exit 1; }

# Parameters of the configuration: the CFG_<cfg> assignment of cfg.mk, continuation lines
# joined.
params=$(sed -e ':a' -e '/\\$/N; s/\\\n//; ta' "$gold/cfg.mk" \
  | awk -v c="CFG_$cfg" '$1 == c && $2 == ":=" { for (i = 3; i <= NF; i++) printf "-G %s ", $i }')
[ -n "$params" ] || { echo "FAIL no CFG_$cfg in $gold/cfg.mk"; exit 1; }

sed -e "s|@GOLD_F@|$out/gold.f|g" -e "s|@GATE_F@|$out/gate.f|g" -e "s|@PARAMS@|$params|g" \
  "$tmpl" > "$out/proof.eqy"
(cd "$out" && timeout "$limit" eqy -f -j "$jobs" -d work proof.eqy > eqy.log 2>&1)
rc=$?
if [ $rc -eq 124 ]; then
  echo "FAIL eqy time-out after $limit s ($out/eqy.log)"
elif [ $rc -ne 0 ]; then
  echo "FAIL eqy exit $rc: $(grep -m 1 -E 'ERROR|FAIL|UNKNOWN|Could not' "$out/eqy.log" | cut -c 1-100)"
elif grep -q 'Successfully proved designs equivalent' "$out/eqy.log" \
  && ! grep -qE 'Could not prove|FAIL|UNKNOWN|ERROR' "$out/eqy.log"; then
  # Every partition that eqy listed must have its own proof line.
  nparts=$(grep -c . "$out/work/partition.list" 2> /dev/null)
  nproved=$(grep -c 'Proved equivalence of partition' "$out/eqy.log")
  if [ -n "$nparts" ] && [ "$nparts" -gt 0 ] && [ "$nparts" = "$nproved" ]; then
    echo "PASS eqy proved the designs equivalent ($nparts partitions, $out/eqy.log)"
  else
    echo "FAIL eqy proved $nproved of ${nparts:-no} partitions ($out/eqy.log)"
  fi
else
  echo "FAIL eqy did not report a proof ($out/eqy.log)"
fi
