#!/usr/bin/env bash
# Prints one line per test run and the closing count; exits non-zero on any failure that is
# not a known failure, and when no test ran.
# Usage: summarize.sh RESULT_DIR KNOWN_FAILURES RUN_ID...
# A run ID is <cfg>/<name>.<seed>; a known-failure line is "<name> reason" (every
# configuration and seed), "<cfg>/<name> reason" (every seed) or "<cfg>/<name>.<seed> reason"
# (that run alone, so that the other seeds of the test still count).
set -u
dir=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0
reason_of() {
  local run=$1 name=${1%.*}
  [ -f "$known" ] || return 1
  awk -v r="$run" -v a="$name" -v b="${name#*/}" '
    /^[[:space:]]*(#|$)/ { next }
    $1 == r || $1 == a || $1 == b { $1 = ""; sub(/^ +/, ""); print; found = 1; exit }
    END { exit !found }' "$known"
}
for run in "$@"; do
  res="$dir/$run.res"
  verdict="FAIL no result (run did not happen)"
  [ -f "$res" ] && verdict=$(head -n 1 "$res")
  if reason=$(reason_of "$run"); then
    if [[ $verdict == PASS* ]]; then
      printf '%-14s %s  (listed as known failure, now passes: remove it from %s)\n' \
        "PASS" "$run" "$known"
      passed=$((passed + 1))
    else
      printf '%-14s %s  %s  [%s]\n' "KNOWN FAILURE" "$run" "${verdict#FAIL }" "$reason"
      known_failed=$((known_failed + 1))
    fi
  elif [[ $verdict == PASS* ]]; then
    printf '%-14s %s  %s\n' "PASS" "$run" "${verdict#PASS }"
    passed=$((passed + 1))
  else
    printf '%-14s %s  %s\n' "FAIL" "$run" "${verdict#FAIL }"
    failed=$((failed + 1))
  fi
done
[ $known_failed -gt 0 ] && echo "$known_failed known failures (run, not counted)"
echo "$passed passed, $failed failed"
if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "ERROR: no test ran" >&2
  exit 1
fi
[ $failed -eq 0 ]
