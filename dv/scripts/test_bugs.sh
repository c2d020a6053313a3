#!/usr/bin/env bash
# Runs the deliberate test bugs of dv/mutants/test_bugs.tsv: for each row, copies rtl/, dv/,
# doc/ (the performance verdict reads doc/known_issues.rst), sw/, syn/, lint/, the Makefile and
# cfg.mk to OUT/<id>/, replaces the row's old line (which must occur exactly once as a whole
# line) by its new line in that copy only, builds the testbench of the row's configuration there
# and runs the row's test only. The same test first runs on the unmodified baseline copy that
# the mutant table shares (dv/scripts/row_base.sh; BASE_DIR, default OUT/../row_base), which
# must pass. A bug is CAUGHT when its test fails by a checker or assertion, a scoreboard
# mismatch, the test's own checks or its cycle watchdog; a build error, a wall-clock time-out or
# a crash is not a kill. Rows run side by side (JOBS at a time; each build takes its compile
# jobs from the make job server it runs under, or two), every build without coverage and
# through one compiler cache. Prints a summary table; exits non-zero when any bug is not caught.
# Usage: dv/scripts/test_bugs.sh [OUT [ID...]]   (OUT defaults to build/test_bugs)
set -u -o pipefail
out=${1:-build/test_bugs}
[ $# -gt 0 ] && shift
only=" $* "
table=dv/mutants/test_bugs.tsv
jobs=${JOBS:-2}
export TEST_TIMEOUT=${TEST_TIMEOUT:-900}
[ -f "$table" ] || { echo "ERROR: $table not found" >&2; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)
export out
export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$out")/ccache}
export CCACHE_NOHASHDIR=1

root=$(pwd)
base=${BASE_DIR:-$(dirname "$out")/row_base}
export root base
# shellcheck source=dv/scripts/row_base.sh
. dv/scripts/row_base.sh
# Copies the sources to $1.
copy_to() {
  local s
  rm -rf "$1" && mkdir -p "$1" || return 1
  for s in $row_srcs; do
    [ ! -e "$s" ] || cp -r "$s" "$1"/ || return 1
  done
}

# One row (tab separated): prints "<id>\t<result>".
one() {
  local id file old new test cfg seed what
  IFS=$'\x1f' read -r id file old new test cfg seed what <<< "${1//$'\t'/$'\x1f'}"
  emit() { printf '%s\t%s\n' "$id" "$1"; }
  if [ -z "$what" ]; then
    emit "NOT RUN: row has fewer than 8 columns"
    return
  fi
  local bv
  bv=$(base_verdict "$cfg" "$test" "$seed")
  if [[ $bv != PASS* ]]; then
    emit "NOT RUN: unmodified design fails $cfg/$test/$seed: $bv"
    return
  fi
  local dir=$out/$id n
  copy_to "$dir" || { emit "NOT RUN: copy to $dir failed"; return; }
  n=$(grep -cFx -- "$old" "$dir/$file" 2> /dev/null)
  if [ "${n:-0}" != 1 ]; then
    emit "NOT RUN: old line found ${n:-0} times in $file, expected once"
    return
  fi
  O=$old N=$new awk '$0 == ENVIRON["O"] { print ENVIRON["N"]; next } { print }' \
    "$dir/$file" > "$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"
  if grep -qFx -- "$old" "$dir/$file" || ! grep -qFx -- "$new" "$dir/$file"; then
    emit "NOT RUN: edit not applied to $file"
    return
  fi
  if ! build_cfg "$dir" "$cfg"; then
    emit "NOT RUN: build error: $dir/make.$cfg.log, $dir/build/test/$cfg/obj"
    return
  fi
  local verdict log how=() first
  verdict=$(run_in "$dir" "$cfg" "$test" "$seed")
  log=$(run_stem "$dir" "$cfg" "$test" "$seed").log
  grep -q 'SCOREBOARD MISMATCH' "$log" && how+=(scoreboard)
  grep -q '%Error' "$log" && how+=(checker)
  grep -qi 'watchdog' "$log" && how+=(watchdog)
  grep -q 'TEST FAILED' "$log" && how+=(test-check)
  if [[ $verdict == PASS* ]]; then
    emit "SURVIVED: $test passed"
  elif [[ $verdict == "FAIL timeout"* ]]; then
    emit "NOT A KILL: wall-clock time-out ($verdict)"
  elif [ ${#how[@]} -eq 0 ]; then
    emit "NOT A KILL: failed without a checker, mismatch or watchdog ($verdict)"
  else
    first=$(grep -m 1 -E 'SCOREBOARD MISMATCH|%Error|watchdog|TEST FAILED' "$log" | cut -c 1-120)
    emit "CAUGHT by ${how[*]}: $first"
    # A caught bug's copy is not needed any more.
    rm -rf "$dir/rtl" "$dir/build"
  fi
}
export -f copy_to one

start=$SECONDS
selected=$out/selected.tsv
awk -F'\t' -v only="$only" '!/^#/ && NF > 0 && (only == "  " || index(only, " " $1 " "))' \
  "$table" > "$selected"
[ -s "$selected" ] || { echo "ERROR: no row selected from $table" >&2; exit 1; }

# Baselines (dv/scripts/row_base.sh): the unmodified copy shared with the mutant table, each
# configuration built once, each (config, test, seed) run once; then the rows.
base_copy || { echo "ERROR: copy to $base failed" >&2; exit 1; }
awk -F'\t' 'NF >= 8 {print $6}' "$selected" | sort -u | xargs -r -P "$jobs" -I{} bash -c \
  'base_build "$1"' _ {}
awk -F'\t' 'NF >= 8 {print $6 " " $5 " " $7}' "$selected" | sort -u \
  | xargs -r -P "$jobs" -L 1 bash -c 'base_run "$1" "$2" "$3"' _
tr '\n' '\0' < "$selected" | xargs -0 -r -n 1 -P "$jobs" bash -c 'one "$1"' _ > "$out/results.tsv"

echo
printf '%-22s %s\n' "BUG" "RESULT"
bad=0
rows=0
while IFS=$'\t' read -r id rest; do
  rows=$((rows + 1))
  r=$(awk -F'\t' -v i="$id" '$1 == i { sub(/^[^\t]*\t/, ""); print; exit }' "$out/results.tsv")
  [ -n "$r" ] || r="NOT RUN: no result"
  printf '%-22s %s\n' "$id" "$r"
  [[ $r == CAUGHT* ]] || bad=$((bad + 1))
done < "$selected"
echo "$rows deliberate test bugs, $((rows - bad)) caught, $bad not caught or not run" \
  "($((SECONDS - start)) s)"
[ $bad -eq 0 ]
