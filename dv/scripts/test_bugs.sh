#!/usr/bin/env bash
# Runs the deliberate test bugs of dv/mutants/test_bugs.tsv: for each row, copies rtl/, dv/,
# doc/ (the performance verdict reads doc/known_issues.rst), sw/, syn/, lint/, the Makefile and
# cfg.mk to OUT/<id>/, replaces the row's old line (which must occur exactly once as a whole line) by its new line in that copy only, builds the testbench of the
# row's configuration there and runs the row's test only. The same test first runs on an
# unmodified copy (OUT/base/), which must pass. A bug is CAUGHT when its test fails by a checker
# or assertion, a scoreboard mismatch, the test's own checks or its cycle watchdog; a build
# error, a wall-clock time-out or a crash is not a kill. Rows run side by side (JOBS at a time,
# each build with two compile jobs), every build without coverage and through one compiler
# cache. Prints a summary table; exits non-zero when any bug is not caught.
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

bin_of() { echo "$1/build/test/$2/obj/Vaxl_tb_top"; }
# Copies the sources to $1.
copy_to() {
  rm -rf "$1" && mkdir -p "$1" && cp -r rtl dv doc lint sw syn Makefile cfg.mk "$1"/
}
# Builds configuration $2 in copy $1 (no coverage, C++ at -O0, two compile jobs).
build_cfg() {
  CCACHE_BASEDIR=$1 make -C "$1" BUILD=build JOBS=2 COVERAGE=0 \
    VL_TB_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    "build/test/$2/obj/Vaxl_tb_top" > "$1/make.$2.log" 2>&1
  [ -x "$(bin_of "$1" "$2")" ]
}
# Runs test $3 with seed $4 on the build of configuration $2 in $1; prints the verdict line.
run() {
  dv/scripts/run_test.sh "$(bin_of "$1" "$2")" "$1/$2.$3.$4.log" "$1/$2.$3.$4.res" "$4" \
    +test="$3" > /dev/null
  head -n 1 "$1/$2.$3.$4.res"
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
  local bres=$out/base/$cfg.$test.$seed.res base="FAIL no baseline"
  [ -f "$bres" ] && base=$(head -n 1 "$bres")
  if [[ $base != PASS* ]]; then
    emit "NOT RUN: unmodified design fails $cfg/$test/$seed: $base"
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
  verdict=$(run "$dir" "$cfg" "$test" "$seed")
  log=$dir/$cfg.$test.$seed.log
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
export -f bin_of copy_to build_cfg run one

start=$SECONDS
selected=$out/selected.tsv
awk -F'\t' -v only="$only" '!/^#/ && NF > 0 && (only == "  " || index(only, " " $1 " "))' \
  "$table" > "$selected"
[ -s "$selected" ] || { echo "ERROR: no row selected from $table" >&2; exit 1; }

# Baselines: one unmodified copy, each configuration built once, each (config, test, seed) run
# once; then the rows.
copy_to "$out/base" || { echo "ERROR: copy to $out/base failed" >&2; exit 1; }
awk -F'\t' 'NF >= 8 {print $6}' "$selected" | sort -u | xargs -r -P "$jobs" -I{} bash -c \
  'build_cfg "$out/base" "$1" || echo "ERROR: baseline build of $1 failed: $out/base/make.$1.log" \
    >&2' _ {}
awk -F'\t' 'NF >= 8 {print $6 " " $5 " " $7}' "$selected" | sort -u \
  | xargs -r -P "$jobs" -L 1 bash -c 'run "$out/base" "$1" "$2" "$3" > /dev/null' _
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
