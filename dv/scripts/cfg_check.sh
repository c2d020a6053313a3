#!/usr/bin/env bash
# Elaborates the top level once per line of a case list and checks the outcome: a legal
# parameter set must elaborate (slang), an illegal one must fail with the named parameter check
# of the top level first and alone, in slang at its default error limit and in Verilator with
# the warning options of the simulation builds: the first error of each tool is the named
# check's message, and no message of either tool names a file other than the top level's (no
# unit check or unit elaboration error follows).
# Usage: cfg_check.sh CASE_LIST LOG_DIR RESULT_FILE
# The result file gets "PASS" or "FAIL <first failing case>"; every case's log is kept.
set -u
top_src=rtl/top/axl_l2c.sv
list=$1
logs=$2
res=$3
mkdir -p "$logs" "$(dirname "$res")"
rm -f "$logs/failures.txt"
cases=0
bad=()
while read -r name expect msg params; do
  [[ -z $name || $name == \#* ]] && continue
  cases=$((cases + 1))
  gopts=()
  vopts=()
  for p in $params; do gopts+=(-G "$p"); vopts+=("-G$p"); done
  log=$logs/$name.log
  slang -f lint/slang_elab.f -f rtl/axl.f --top axl_l2c "${gopts[@]}" > "$log" 2>&1
  rc=$?
  if [ "$expect" = pass ]; then
    if [ $rc -ne 0 ] || ! grep -q "Build succeeded" "$log"; then bad+=("$name: did not elaborate"); fi
  elif [ "$expect" = fail ]; then
    vlog=$logs/$name.verilator.log
    verilator --lint-only -Wall -Wno-fatal -Werror-USERFATAL -f rtl/axl.f --top-module axl_l2c \
        "${vopts[@]}" > "$vlog" 2>&1
    vrc=$?
    want="parameter check $msg failed"
    # slang: "file:line:col: error: ..." lines; Verilator: "%Error...: file:line:col: ..." lines.
    s_first=$(grep -m1 ': error: ' "$log")
    s_other=$(grep -E ': (error|warning): ' "$log" | grep -v "^$top_src:" | head -n 1)
    v_first=$(grep -m1 '^%Error' "$vlog")
    v_other=$(grep -E '^%(Error|Warning)[^ ]*: [^ ]+:[0-9]+:' "$vlog" | grep -v -F ": $top_src:" \
        | head -n 1)
    if [ $rc -eq 0 ]; then
      bad+=("$name: elaborated in slang, expected failure")
    elif [[ $s_first != "$top_src:"*"$want"* ]]; then
      bad+=("$name: slang's first error is not the top level's $msg: ${s_first:-none}")
    elif [ -n "$s_other" ]; then
      bad+=("$name: slang reports a unit after the top level's check: $s_other")
    elif [ $vrc -eq 0 ]; then
      bad+=("$name: elaborated in Verilator, expected failure")
    elif [[ $v_first != "%Error-USERFATAL: $top_src:"*"$want"* ]]; then
      bad+=("$name: Verilator's first error is not the top level's $msg: ${v_first:-none}")
    elif [ -n "$v_other" ]; then
      bad+=("$name: Verilator reports a unit after the top level's check: $v_other")
    fi
  else
    bad+=("$name: unknown expectation '$expect'")
  fi
done < "$list"
if [ $cases -eq 0 ]; then
  echo "FAIL no case in $list" > "$res"
elif [ ${#bad[@]} -gt 0 ]; then
  printf '%s\n' "${bad[@]}" > "$logs/failures.txt"
  echo "FAIL ${bad[0]} (${#bad[@]} of $cases cases; $logs/failures.txt)" > "$res"
else
  echo "PASS $cases cases" > "$res"
fi
