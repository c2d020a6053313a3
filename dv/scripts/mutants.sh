#!/usr/bin/env bash
# Runs the mutant table (make mutants; doc/test_plan.rst, "Mutants").
# Usage: mutants.sh TABLE OUT_DIR [ID...]
# For each row: copies rtl/ to OUT_DIR/<id>/rtl (dv/, lint/, the Makefile and cfg.mk are linked,
# not copied: only the RTL is changed, and only in the copy), replaces the row's old text, which
# must occur exactly once on the row's line, by its new text, builds the testbench of the row's
# configuration there (COVERAGE=0, C++ at -O0, through the shared compiler cache) and runs the
# row's test and seed. The same test first runs on the unmodified baseline copy that the
# test-bug table shares (dv/scripts/row_base.sh; BASE_DIR, default OUT_DIR/../row_base), which
# must pass.
# A mutant is KILLED only when the row's checker reports it in the run's log:
#   scoreboard  a "SCOREBOARD MISMATCH" line (end-to-end scoreboard against the model)
#   assertion   an assertion of the RTL (an %Error line naming a source file of rtl/)
#   protocol    a protocol checker (an %Error line naming a file of dv/checkers/)
#   watchdog    the test's cycle watchdog ("watchdog:" line)
#   test        the test's own checks ("CHECK FAILED" line)
# and the run failed. A build error, a wall-clock time-out, a crash, or a failure reported by
# another checker only is no kill (listed, with what did report it). A survivor with a waiver
# reason in its row is WAIVED; more than two waivers fail, and no other survivor passes (a
# mention of its id elsewhere, in doc/known_issues.rst or a note, waives nothing). A survivor
# whose waiver field is "eqy:<template> <reason>" is proved
# equivalent: dv/scripts/mutant_eqy.sh runs the eqy template (dv/formal/) on the unmodified
# design against the mutant's copy in the row's configuration; the row is PROVED EQUIVALENT
# only when eqy proves it (not a waiver), and fails otherwise. Exits non-zero unless every row
# is killed, proved equivalent or waived. Environment: JOBS (mutants
# built and run side by side, default 3; each build compiles with two jobs), TEST_TIMEOUT
# (seconds per run), CCACHE_DIR (default OUT_DIR/../ccache, shared by every copy), BASE_DIR,
# EQY_JOBS and EQY_TIMEOUT (dv/scripts/mutant_eqy.sh).
set -u -o pipefail
table=${1:?usage: mutants.sh TABLE OUT_DIR [ID...]}
out=${2:?usage: mutants.sh TABLE OUT_DIR [ID...]}
shift 2
only=" $* "
root=$(pwd)
[[ $out == /* ]] || out=$root/$out
jobs=${JOBS:-3}
export TEST_TIMEOUT=${TEST_TIMEOUT:-900}
export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$out")/ccache}
export CCACHE_NOHASHDIR=1
command -v ccache > /dev/null && export OBJCACHE=ccache
[ -f "$table" ] || { echo "ERROR: mutant table $table not found (make mutants-draw)" >&2; exit 1; }
[ -d rtl ] && [ -f cfg.mk ] || { echo "ERROR: run from the repository root" >&2; exit 1; }
mkdir -p "$out"
base=${BASE_DIR:-$(dirname "$out")/row_base}
# shellcheck source=dv/scripts/row_base.sh
. dv/scripts/row_base.sh

# Rows: id file line class config old new test seed checker waiver note (tab separated).
rows=$out/rows.tsv
awk -F'\t' '!/^#/ && $1 != "id" && NF > 0' "$table" > "$rows"
[ -s "$rows" ] || { echo "ERROR: no row in $table" >&2; exit 1; }

# Makes a copy in $1: rtl/ copied, the rest linked.
make_copy() {
  rm -rf "$1" && mkdir -p "$1" && cp -r "$root/rtl" "$1/" || return 1
  ln -s "$root/dv" "$root/doc" "$root/lint" "$root/sw" "$root/Makefile" "$root/cfg.mk" "$1/" || return 1
  [ -d "$root/syn" ] && ln -s "$root/syn" "$1/"
  return 0
}
# Checkers that reported something in log $1.
# An %Error line names its source file (with or without its folder): one under rtl/ is an
# assertion of the design, one under dv/checkers/ a protocol checker.
reporters() {
  local how=() f
  grep -q 'SCOREBOARD MISMATCH' "$1" && how+=(scoreboard)
  for f in $(grep -oE '%Error: [^ :]+\.svh?:[0-9]+: (Assertion failed|axl_tb_top)' "$1" \
    | sed -E 's/^%Error: ([^:]+):.*/\1/' | sort -u); do
    f=${f##*/}
    if [ -n "$(find "$root/rtl" -name "$f" -print -quit)" ]; then
      [[ " ${how[*]:-} " == *" assertion "* ]] || how+=(assertion)
    elif [ -e "$root/dv/checkers/$f" ]; then
      [[ " ${how[*]:-} " == *" protocol "* ]] || how+=(protocol)
    elif [ -n "$(find "$root/dv/unit" -name "$f" -print -quit)" ]; then
      # A unit test's own check ($error in its testbench).
      [[ " ${how[*]:-} " == *" test "* ]] || how+=(test)
    fi
  done
  grep -q 'watchdog:' "$1" && how+=(watchdog)
  # The test's own checks: CHECK FAILED (top-level tests); a unit test's check line, "ERROR:
  # cycle N:" (bank and prefetcher unit tests) or "%Error: <time> [<instance>]" (register
  # block unit test).
  if grep -qE 'CHECK FAILED|^ERROR: cycle [0-9]+:|^%Error: [0-9]+ \[[0-9]+\] ' "$1"; then
    [[ " ${how[*]:-} " == *" test "* ]] || how+=(test)
  fi
  echo "${how[*]:-}"
}
export -f make_copy reporters
export root out base

# One mutant: prints "<id>\t<result>".
one() {
  local id file line class cfg old new test seed checker waiver note
  # Tabs become a non-white separator, so that empty fields (the waiver) are kept.
  IFS=$'\x1f' read -r id file line class cfg old new test seed checker waiver note \
    <<< "${1//$'\t'/$'\x1f'}"
  local dir=$out/$id r verdict how log n
  emit() { printf '%s\t%s\n' "$id" "$1"; }
  if [[ $new == TODO || $test == TODO || $checker == TODO || -z $new || -z $test ]]; then
    emit "NOT RUN: row incomplete (new text, test or checker is TODO)"
    return
  fi
  case $checker in scoreboard | assertion | protocol | watchdog | test) ;;
    *) emit "NOT RUN: unknown checker '$checker'"; return ;;
  esac
  local bv
  bv=$(base_verdict "$cfg" "$test" "$seed")
  if [[ $bv != PASS* ]]; then
    emit "NOT RUN: unmodified design fails $cfg/$test.$seed: $bv"
    return
  fi
  make_copy "$dir" || { emit "NOT RUN: copy failed"; return; }
  n=$(sed -n "${line}p" "$dir/$file" 2> /dev/null | grep -oF -- "$old" | wc -l)
  if [ "$n" != 1 ]; then
    emit "NOT RUN: old text found $n times on $file:$line, expected once"
    return
  fi
  O=$old N=$new L=$line perl -i -pe \
    'if ($. == $ENV{L}) { my $i = index($_, $ENV{O}); substr($_, $i, length $ENV{O}) = $ENV{N}; }' \
    "$dir/$file"
  if cmp -s "$dir/$file" "$root/$file"; then
    emit "NOT RUN: the edit left $file unchanged"
    return
  fi
  if ! build_cfg "$dir" "$cfg"; then
    emit "NOT A KILL: build error ($dir/make.$cfg.log)"
    return
  fi
  verdict=$(run_in "$dir" "$cfg" "$test" "$seed")
  log=$dir/${cfg//\//_}.${test//\//_}.$seed.log
  how=$(reporters "$log")
  if [[ $verdict == PASS* ]]; then
    r="SURVIVED: $cfg/$test.$seed passed"
    if [[ $waiver == eqy:* ]]; then
      local tmpl proof
      tmpl=${waiver#eqy:}
      tmpl=${tmpl%% *}
      proof=$(dv/scripts/mutant_eqy.sh "$root/$tmpl" "$cfg" "$root" "$dir" "$dir/eqy" | tail -n 1)
      if [[ $proof == PASS* ]]; then
        r="PROVED EQUIVALENT: ${proof#PASS }"
      else
        r="SURVIVED: $cfg/$test.$seed passed; not proved equivalent: ${proof#FAIL }"
      fi
    elif [ -n "$waiver" ]; then
      r="WAIVED: $waiver"
    fi
  elif [[ $verdict == "FAIL timeout"* ]]; then
    r="NOT A KILL: wall-clock time-out ($verdict)"
  elif [[ " $how " == *" $checker "* ]]; then
    r="KILLED by $checker: $(grep -m 1 -E 'SCOREBOARD MISMATCH|%Error|watchdog:|CHECK FAILED|^ERROR:' \
      "$log" | cut -c 1-110)"
  elif [ -n "$how" ]; then
    r="NOT A KILL: reported by $how, not by $checker ($log)"
  else
    r="NOT A KILL: failed without a checker report ($verdict)"
  fi
  emit "$r"
  # A killed mutant's copy is not needed any more.
  [[ $r == KILLED* ]] && rm -rf "$dir/rtl" "$dir/build"
}
export -f one

start=$(date +%s)
selected=$out/selected.tsv
awk -F'\t' -v only="$only" 'only == "  " || index(only, " " $1 " ")' "$rows" > "$selected"
[ -s "$selected" ] || { echo "ERROR: no row selected" >&2; exit 1; }

# Baselines (dv/scripts/row_base.sh): the unmodified copy shared with the test-bug table, each
# configuration built once, each (config, test, seed) run once.
base_copy || { echo "ERROR: copy to $base failed" >&2; exit 1; }
cut -f 5 "$selected" | sort -u | xargs -r -P "$jobs" -I{} bash -c 'base_build "$1"' _ {}
awk -F'\t' '{print $5 " " $8 " " $9}' "$selected" | sort -u | xargs -r -P "$jobs" -L 1 bash -c \
  'base_run "$1" "$2" "$3"' _

tr '\n' '\0' < "$selected" | xargs -0 -r -n 1 -P "$jobs" bash -c 'one "$1"' _ \
  > "$out/results.tsv"

echo
printf '%-6s %-36s %-8s %s\n' ID LINE CLASS RESULT
bad=0
waived=0
killed=0
proved=0
while IFS=$'\t' read -r id file line class rest; do
  r=$(awk -F'\t' -v i="$id" '$1 == i { sub(/^[^\t]*\t/, ""); print; exit }' "$out/results.tsv")
  [ -n "$r" ] || r="NOT RUN: no result"
  printf '%-6s %-36s %-8s %s\n' "$id" "$file:$line" "$class" "$r"
  case $r in
    KILLED*) killed=$((killed + 1)) ;;
    PROVED*) proved=$((proved + 1)) ;;
    WAIVED*) waived=$((waived + 1)) ;;
    *) bad=$((bad + 1)) ;;
  esac
done < "$selected"
total=$(grep -c . "$selected")
echo "mutants: $total rows, $killed killed, $proved proved equivalent, $waived waived," \
  "$bad survived or not run ($(($(date +%s) - start)) s)"
[ "$waived" -le 2 ] || { echo "ERROR: $waived waivers, at most two allowed" >&2; exit 1; }
[ "$bad" -eq 0 ]
