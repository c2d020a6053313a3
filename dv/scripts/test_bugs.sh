#!/usr/bin/env bash
# Runs the deliberate test bugs of dv/mutants/test_bugs.tsv: for each row, copies rtl/, dv/,
# sw/, syn/, lint/, the Makefile and cfg.mk to OUT/<id>/, replaces the row's old line (which must occur
# exactly once as a whole line) by its new line in that copy only, builds the testbench of the
# row's configuration there and runs the row's test. The same test first runs on an unmodified
# copy (OUT/base/), which must pass. A bug is CAUGHT when its test fails by a checker or
# assertion, a scoreboard mismatch, the test's own checks or its cycle watchdog; a build error,
# a wall-clock time-out or a crash is not a kill. Prints a summary table; exits non-zero when
# any bug is not caught.
# Usage: dv/scripts/test_bugs.sh [OUT [ID...]]   (OUT defaults to build/test_bugs)
set -u
out=${1:-build/test_bugs}
[ $# -gt 0 ] && shift
only=" $* "
table=dv/mutants/test_bugs.tsv
jobs=${JOBS:-2}
export TEST_TIMEOUT=${TEST_TIMEOUT:-900}
bin_of() { echo "$1/build/test/$2/obj/Vaxl_tb_top"; }
[ -f "$table" ] || { echo "ERROR: $table not found" >&2; exit 1; }

# Copies the sources to $1; builds configuration $2 in such a copy.
build_copy() {
  rm -rf "$1" && mkdir -p "$1" && cp -r rtl dv lint sw syn Makefile cfg.mk "$1"/ || return 1
}
mkdir -p "$out"
# The builds have no coverage, compile their C++ at -O0 and share one compiler cache.
export CCACHE_DIR=${CCACHE_DIR:-$(cd "$(dirname "$out")" 2> /dev/null && pwd)/ccache}
build_cfg() {
  CCACHE_BASEDIR=$(cd "$1" && pwd) make -C "$1" BUILD=build JOBS="$jobs" COVERAGE=0 \
    VL_EXTRA="-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0" \
    "build/test/$2/obj/Vaxl_tb_top" > "$1/make.$2.log" 2>&1
  [ -x "$(bin_of "$1" "$2")" ]
}
# Runs test $3 with seed $4 on the build of configuration $2 in $1; prints the verdict line.
run() {
  dv/scripts/run_test.sh "$(bin_of "$1" "$2")" "$1/$2.$3.$4.log" "$1/$2.$3.$4.res" "$4" \
    +test="$3"
  head -n 1 "$1/$2.$3.$4.res"
}

declare -A base_built base_verdict result
rows=()
base_copied=
while IFS=$'\t' read -r id file old new test cfg seed what; do
  [[ -z $id || $id == \#* ]] && continue
  [[ $only != "  " && $only != *" $id "* ]] && continue
  rows+=("$id")
  if [ -z "$what" ]; then
    result[$id]="NOT RUN: row has fewer than 8 columns"
    continue
  fi
  # Baseline: the unmodified design must pass the test.
  key="$cfg/$test/$seed"
  if [ -z "${base_built[$cfg]:-}" ]; then
    [ -n "$base_copied" ] || build_copy "$out/base"
    base_copied=yes
    if build_cfg "$out/base" "$cfg"; then base_built[$cfg]=ok; else base_built[$cfg]=fail; fi
  fi
  if [ -z "${base_verdict[$key]:-}" ]; then
    if [ "${base_built[$cfg]}" = ok ]; then
      base_verdict[$key]=$(run "$out/base" "$cfg" "$test" "$seed")
    else
      base_verdict[$key]="FAIL build failed: $out/base/make.$cfg.log"
    fi
  fi
  if [[ ${base_verdict[$key]} != PASS* ]]; then
    result[$id]="NOT RUN: unmodified design fails $key: ${base_verdict[$key]}"
    continue
  fi
  dir=$out/$id
  if ! build_copy "$dir"; then
    result[$id]="NOT RUN: copy to $dir failed"
    continue
  fi
  n=$(grep -cFx -- "$old" "$dir/$file" 2> /dev/null)
  if [ "${n:-0}" != 1 ]; then
    result[$id]="NOT RUN: old line found ${n:-0} times in $file, expected once"
    continue
  fi
  O=$old N=$new awk '$0 == ENVIRON["O"] { print ENVIRON["N"]; next } { print }' \
    "$dir/$file" > "$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"
  if grep -qFx -- "$old" "$dir/$file" || ! grep -qFx -- "$new" "$dir/$file"; then
    result[$id]="NOT RUN: edit not applied to $file"
    continue
  fi
  if ! build_cfg "$dir" "$cfg"; then
    result[$id]="NOT RUN: build error: $dir/make.$cfg.log, $dir/build/test/$cfg/obj"
    continue
  fi
  verdict=$(run "$dir" "$cfg" "$test" "$seed")
  log=$dir/$cfg.$test.$seed.log
  how=()
  grep -q 'SCOREBOARD MISMATCH' "$log" && how+=(scoreboard)
  grep -q '%Error' "$log" && how+=(checker)
  grep -qi 'watchdog' "$log" && how+=(watchdog)
  grep -q 'TEST FAILED' "$log" && how+=(test-check)
  if [[ $verdict == PASS* ]]; then
    r="SURVIVED: $test passed"
  elif [[ $verdict == "FAIL timeout"* ]]; then
    r="NOT A KILL: wall-clock time-out ($verdict)"
  elif [ ${#how[@]} -eq 0 ]; then
    r="NOT A KILL: failed without a checker, mismatch or watchdog ($verdict)"
  else
    first=$(grep -m 1 -E 'SCOREBOARD MISMATCH|%Error|watchdog|TEST FAILED' "$log" | cut -c 1-120)
    r="CAUGHT by ${how[*]}: $first"
  fi
  result[$id]=$r
done < "$table"

[ ${#rows[@]} -gt 0 ] || { echo "ERROR: no row selected from $table" >&2; exit 1; }
echo
printf '%-18s %s\n' "BUG" "RESULT"
bad=0
for id in "${rows[@]}"; do
  printf '%-18s %s\n' "$id" "${result[$id]}"
  [[ ${result[$id]} == CAUGHT* ]] || bad=$((bad + 1))
done
echo "${#rows[@]} deliberate test bugs, $((${#rows[@]} - bad)) caught, $bad not caught or not run"
[ $bad -eq 0 ]
