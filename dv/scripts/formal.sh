#!/usr/bin/env bash
# Formal checks of the common cells (doc/formal.rst), run from the repository root:
# 1. every task of every dv/formal/*.sby must end PASS (SymbiYosys status file);
# 2. the cells whose contract has no combinational path from an input to an output (list
#    below) must show none in Yosys;
# 3. every deliberate fault of dv/formal/faults.list, applied to a copy of its cell, must make
#    its proof task or path check fail (a pass, an error or a time-out fails the check);
# 4. the wrappers' properties, as concurrent assertions, must hold in the random Verilator run
#    dv/formal/tb_axl_formal.sv (seeds below, judged by dv/scripts/run_test.sh).
# Outputs go to ${BUILD:-build}/formal/. FORMAL_JOBS (default 2) runs are in parallel.
set -u
root=$(pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
out=$build/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-300}
seeds="1 2"
# Path checks: "<module> <cell file> <parameter or ->".
comb_checks="axl_spill_reg rtl/common/axl_spill_reg.sv -
axl_fifo rtl/common/axl_fifo.sv FallThrough=0"
fdir=$root/dv/formal
for tool in sby yosys yosys-abc verilator perl; do
  command -v $tool > /dev/null || { echo "ERROR: $tool not found on PATH" >&2; exit 1; }
done
compgen -G "$fdir/*.sby" > /dev/null || { echo "ERROR: no .sby file in $fdir" >&2; exit 1; }
rm -rf "$out/proof" "$out/comb" "$out/fault" "$out/sim"
mkdir -p "$out/proof" "$out/comb" "$out/fault" "$out/sim"

# run_sby SBYFILE TASK WORKDIR: runs one task from dv/formal, where the [files] paths start.
run_sby() {
  (cd "$fdir" && timeout "$limit" sby -f -d "$3" "$1" "$2" > "$3.log" 2>&1)
  head -n 1 "$3/status" 2> /dev/null | awk '{print $1}' | grep . || echo "NO-STATUS"
}

# run_comb TOP FILE PARAM LOG: PASS when no input port reaches an output port through
# combinational cells only, FAIL when one does, ERROR when the cell does not elaborate. The
# cells' payload registers are axl_cg_reg groups (the clock gate a black box here).
run_comb() {
  local g=""
  [ "$3" = - ] || g="-G $3"
  if yosys -q -l "$4" -p "read_slang -D SYNTHESIS -I $root/rtl/include $root/rtl/pkg/axl_pkg.sv \
      $root/rtl/common/axl_cg_reg.sv $root/rtl/common/axl_clk_gate.sv \
      $2 --top $1 $g; hierarchy -check -top $1; proc; opt_clean; \
      select -assert-none i:* %coe* o:* %i" > /dev/null 2>&1; then
    echo PASS
  elif grep -q 'Assertion failed: selection is not empty' "$4"; then
    echo FAIL
  else
    echo ERROR
  fi
}

# One job per line: "proof SBY TASK", "comb TOP FILE PARAM" or
# "fault NAME SBY-OR-comb TASK-OR-PARAM CELL OLD ~> NEW".
job() {
  local kind name sby task cell rest old new status dir copy
  read -r kind name sby task cell rest <<< "$1"
  if [ "$kind" = proof ]; then
    task=$sby
    sby=$name
    status=$(run_sby "$fdir/$sby.sby" "$task" "$out/proof/${sby}_$task")
    [ "$status" = PASS ] && echo "PASS  proof $sby $task" \
      || echo "FAIL  proof $sby $task: $status ($out/proof/${sby}_$task.log)"
    return
  fi
  if [ "$kind" = comb ]; then
    status=$(run_comb "$name" "$root/$sby" "$task" "$out/comb/$name.$task.log")
    [ "$status" = PASS ] && echo "PASS  comb $name $task" \
      || echo "FAIL  comb $name $task: $status ($out/comb/$name.$task.log)"
    return
  fi
  old=${rest%% ~> *}
  new=${rest#* ~> }
  dir=$out/fault/$name
  copy=$dir/$(basename "$cell")
  mkdir -p "$dir"
  if [ "$(grep -cF -- "$old" "$root/$cell")" != 1 ]; then
    echo "FAIL  fault $name: '$old' is not on exactly one line of $cell"
    return
  fi
  perl -pe 'BEGIN { $o = shift; $n = shift } s/\Q$o\E/$n/' "$old" "$new" "$root/$cell" > "$copy"
  if [ "$sby" = comb ]; then
    status=$(run_comb "$(basename "$cell" .sv)" "$copy" "$task" "$dir/comb.log")
    [ "$status" = FAIL ] && echo "PASS  fault $name (comb $task fails)" \
      || echo "FAIL  fault $name: comb $task ended $status, expected FAIL ($dir/comb.log)"
    return
  fi
  # The task reads the faulty copy in place of the cell.
  sed "s|^\($(basename "$cell")\) .*|\1 $copy|" "$fdir/$sby.sby" > "$dir/$sby.sby"
  status=$(run_sby "$dir/$sby.sby" "$task" "$dir/run")
  [ "$status" = FAIL ] && echo "PASS  fault $name ($sby $task fails)" \
    || echo "FAIL  fault $name: $sby $task ended $status, expected FAIL ($dir/run.log)"
}
export -f job run_sby run_comb
export root fdir out limit

start=$(date +%s)
# The simulation build runs beside the proofs.
verilator --binary --timing --assert -Wall -j 2 -Mdir "$out/sim/obj" \
  lint/verilator.vlt lint/verilator_unit.vlt +incdir+rtl/include +incdir+dv/formal \
  rtl/pkg/axl_pkg.sv -f rtl/common/common.f dv/formal/axl_*_prop.sv dv/formal/tb_axl_*.sv \
  --top-module tb_axl_formal > "$out/sim/build.log" 2>&1 &
sim_build=$!

{
  for f in "$fdir"/*.sby; do
    sby=$(basename "$f" .sby)
    # A file that lists no task still gets a run, which then fails for want of a status.
    tasks=$(sby --dumptasks "$f")
    for task in ${tasks:-no-task-listed}; do
      echo "proof $sby $task"
    done
  done
  sed -e 's/^/comb /' <<< "$comb_checks"
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e 's/^/fault /' "$fdir/faults.list"
} > "$out/jobs.txt"
tr '\n' '\0' < "$out/jobs.txt" \
  | xargs -0 -n 1 -P "$jobs" bash -c 'job "$1"' job > "$out/results.txt"

# Random simulation of the same properties as concurrent assertions.
if wait $sim_build; then
  for s in $seeds; do
    dv/scripts/run_test.sh "$out/sim/obj/Vtb_axl_formal" "$out/sim/seed$s.log" \
      "$out/sim/seed$s.res" "$s"
    echo "$(head -n 1 "$out/sim/seed$s.res" | awk '{print $1}')  sim tb_axl_formal seed $s:" \
      "$(cat "$out/sim/seed$s.res")" >> "$out/results.txt"
  done
else
  echo "FAIL  sim tb_axl_formal: build failed ($out/sim/build.log)" >> "$out/results.txt"
fi

sort -k2 "$out/results.txt"
total=$(grep -c . "$out/results.txt")
failed=$(grep -vc '^PASS' "$out/results.txt")
echo "formal: $((total - failed)) of $total checks passed in $(($(date +%s) - start)) s"
[ "$total" -gt 0 ] && [ "$failed" -eq 0 ]
