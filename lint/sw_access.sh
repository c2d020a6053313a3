#!/usr/bin/env bash
# Register access width of the C sources in sw/, as the compiler emits them for a 32-bit RISC-V
# and a Cortex-M0 (clang-14, freestanding, -O2). Register accesses are the only volatile ones in
# sw/, so the check reads clang's own code in two forms:
# - the optimized LLVM IR of each file: every volatile load and store must be 32 bits wide and
#   4-byte aligned (a byte or halfword one, or a 32-bit one of alignment 1 as a packed struct
#   gives, which the back end splits into bytes, is a failure wherever it was inlined), and the
#   driver must have some;
# - the assembly of the access functions axl_l2c_reg_read and axl_l2c_reg_write: exactly one
#   word load (lw / ldr) and one word store (sw / str) and no byte or halfword access.
# Freestanding targets have no C library: the one definition the generated header takes from
# <assert.h> (static_assert) comes from a stub written into OUT.
# Usage: lint/sw_access.sh OUT FILE.c...
set -u
out=$1
shift
cc=${CLANG:-clang-14}
command -v "$cc" > /dev/null || { echo "ERROR: $cc not found (Debian package clang-14)" >&2; exit 1; }
[ $# -gt 0 ] || { echo "ERROR: no C source given" >&2; exit 1; }
mkdir -p "$out/include"
echo '#define static_assert _Static_assert' > "$out/include/assert.h"
narrow_rv='^\s+(lb|lbu|lh|lhu|sb|sh)\s'
word_rv_ld='^\s+lw\s'
word_rv_st='^\s+sw\s'
narrow_arm='^\s+(ldrb|ldrh|ldrsb|ldrsh|strb|strh)\s'
word_arm_ld='^\s+ldr\s'
word_arm_st='^\s+str\s'
rc=0
total_vol=0
found_fns=0
for target in riscv32-unknown-elf thumbv6m-none-eabi; do
  case $target in
    riscv*) narrow=$narrow_rv ld=$word_rv_ld st=$word_rv_st ;;
    *) narrow=$narrow_arm ld=$word_arm_ld st=$word_arm_st ;;
  esac
  for f in "$@"; do
    base="$out/$target.$(basename "$f" .c)"
    flags=(--target="$target" -ffreestanding -O2 -std=c11 -Wall -Wextra -Werror
      -isystem "$out/include" -Isw)
    if ! "$cc" "${flags[@]}" -S -emit-llvm "$f" -o "$base.ll" \
      || ! "$cc" "${flags[@]}" -S "$f" -o "$base.s"; then
      echo "ERROR: $cc $target failed on $f" >&2
      rc=1
      continue
    fi
    # A 32-bit access of alignment below 4 (a packed struct's) is lowered to byte accesses.
    word='volatile i32[ ,].*, align (4|8|16)($|,)'
    vol_word=$(grep -cE "(load|store) $word" "$base.ll")
    vol_other=$(grep -E '(load|store) volatile ' "$base.ll" | grep -cvE "$word")
    total_vol=$((total_vol + vol_word))
    echo "sw access $target $f: $vol_word aligned 32-bit volatile accesses, $vol_other others"
    if [ "$vol_other" -ne 0 ]; then
      echo "ERROR: $f: $vol_other register accesses not 32 bits wide and aligned on $target" >&2
      grep -nE '(load|store) volatile ' "$base.ll" | grep -vE "$word" | head -5 >&2
      rc=1
    fi
    for fn in axl_l2c_reg_read axl_l2c_reg_write; do
      grep -qE "^$fn:" "$base.s" || continue
      found_fns=$((found_fns + 1))
      body=$(awk -v fn="$fn:" '$1 == fn {on = 1; next} on && /^\.Lfunc_end/ {exit} on' "$base.s")
      n_narrow=$(grep -cE "$narrow" <<< "$body")
      if [ "$fn" = axl_l2c_reg_read ]; then pat=$ld; else pat=$st; fi
      n_word=$(grep -cE "$pat" <<< "$body")
      echo "sw access $target $fn: $n_word word, $n_narrow byte or halfword instructions"
      if [ "$n_narrow" -ne 0 ] || { [ "$fn" = axl_l2c_reg_write ] && [ "$n_word" -ne 1 ]; } \
        || [ "$n_word" -lt 1 ]; then
        echo "ERROR: $fn on $target is not one word access" >&2
        rc=1
      fi
    done
  done
done
if [ "$found_fns" -ne 4 ]; then
  echo "ERROR: axl_l2c_reg_read and axl_l2c_reg_write not found once per target in $*" >&2
  rc=1
fi
if [ "$total_vol" -eq 0 ]; then
  echo "ERROR: no register access found in $*: nothing was checked" >&2
  rc=1
fi
exit $rc
