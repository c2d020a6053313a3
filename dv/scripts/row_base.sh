# Copies, builds and baseline runs shared by the mutant table (mutants.sh) and the test-bug
# table (test_bugs.sh); sourced by both, from the repository root ($root).
#
# Each row is built in a copy of its own; the unmodified design is built and run once in the
# baseline copy $base (both tables use the same one, BASE_DIR, default <OUT>/../row_base), in
# every configuration and (configuration, test, seed) that a selected row of either table
# names, so that the two tables, even when they run side by side (make ci), build each
# configuration of the baseline and run each baseline test once. Every build is the Makefile's
# own rule in the copy, without coverage, C++ at -O0, through the shared compiler cache, with
# the copy as the cache's base folder, so that the unchanged C++ of a row's copy hits the cache
# filled by the baseline. Locks (flock) keep two scripts from copying, building or running the
# same baseline item at once; the baseline copy is made again when its sources differ from the
# repository's, and a baseline run is reused only when its result is newer than its binary.

# Sources of a copy. A row's copy holds them all (mutants.sh links those it does not change).
row_srcs="rtl dv doc lint sw syn Makefile cfg.mk"

# Binary of configuration $2 in copy $1. Configuration "unit:<unit>/<tb>" names a unit bench of
# dv/unit/unit_tests.list (for a line of a cell that no configuration instantiates).
bin_of() {
  if [[ $2 == unit:* ]]; then
    local t=${2#unit:}
    echo "$1/build/test/unit/obj/${t##*/}/V${t##*/}"
  else
    echo "$1/build/test/$2/obj/Vaxl_tb_top"
  fi
}
# Builds configuration $2 in copy $1 (no coverage, C++ at -O0; under a make's job server the
# build takes its jobs from it, otherwise two). OPT_SLOW stays empty (gcc's default, -O0), so
# that the model's and the one-time code's precompiled headers are two commands to the
# compiler cache (the Makefile, VL_UNIT_OPT).
build_cfg() {
  local bin
  bin=$(bin_of "$1" "$2")
  CCACHE_BASEDIR=$1 make -C "$1" BUILD=build COVERAGE=0 JOBS=2 \
    VL_TB_OPT="OPT_FAST=-O0 OPT_GLOBAL=-O0" \
    "${bin#"$1"/}" > "$1/make.${2//[:\/]/_}.log" 2>&1
  [ -x "$bin" ]
}
# Log and result stem of test $3 seed $4 of configuration $2 in copy $1.
run_stem() {
  echo "$1/${2//\//_}.${3//\//_}.$4"
}
# Runs test $3 seed $4 of configuration $2 in copy $1; prints the verdict line.
run_in() {
  local stem
  stem=$(run_stem "$@")
  if [[ $2 == unit:* ]]; then
    dv/scripts/run_test.sh "$(bin_of "$1" "$2")" "$stem.log" "$stem.res" "$4" > /dev/null
  else
    dv/scripts/run_test.sh "$(bin_of "$1" "$2")" "$stem.log" "$stem.res" "$4" +test="$3" \
      > /dev/null
  fi
  head -n 1 "$stem.res"
}

# The baseline copy: made (again) unless it holds the repository's sources.
base_copy() {
  mkdir -p "$(dirname "$base")" || return 1
  (
    flock 9
    local s fresh=1
    for s in $row_srcs; do
      [ -e "$root/$s" ] || continue
      diff -rq --no-dereference "$root/$s" "$base/$s" > /dev/null 2>&1 || fresh=0
    done
    [ $fresh -eq 1 ] && exit 0
    rm -rf "$base" && mkdir -p "$base" || exit 1
    for s in $row_srcs; do
      [ ! -e "$root/$s" ] || cp -r "$root/$s" "$base/" || exit 1
    done
  ) 9> "$base.lock"
}
# Builds configuration $1 in the baseline copy (make does nothing when it is up to date).
base_build() {
  (
    flock 9
    build_cfg "$base" "$1"
  ) 9> "$base/.build.${1//[:\/]/_}.lock" \
    || echo "ERROR: baseline build of $1 failed: $base/make.${1//[:\/]/_}.log" >&2
}
# Runs test $2 seed $3 of configuration $1 in the baseline copy, unless its result is newer
# than the binary.
base_run() {
  local stem
  stem=$(run_stem "$base" "$1" "$2" "$3")
  (
    flock 9
    [ "$stem.res" -nt "$(bin_of "$base" "$1")" ] || run_in "$base" "$1" "$2" "$3" > /dev/null
  ) 9> "$stem.lock"
}
# Result line of the baseline run of test $2 seed $3 of configuration $1.
base_verdict() {
  local res
  res=$(run_stem "$base" "$1" "$2" "$3").res
  if [ -f "$res" ]; then head -n 1 "$res"; else echo "FAIL no baseline"; fi
}
export -f bin_of build_cfg run_stem run_in base_copy base_build base_run base_verdict
export row_srcs
