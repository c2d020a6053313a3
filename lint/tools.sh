#!/usr/bin/env bash
# Tool check of make tools: each tool the targets call, first on PATH, with its version against
# the one the project is built and tested with. Prints one line per tool (ok, WRONG VERSION or
# MISSING, with where to get it) and exits 1 when a required tool is missing or has another
# version. Optional tools (needed by one target only) are reported and do not fail the check.
set -u
rc=0

# check NAME REQUIRED(1/0) WANT GOT HINT: WANT is a pattern the version text must match.
check() {
  local name=$1 required=$2 want=$3 got=$4 hint=$5 what
  if [ -z "$got" ]; then
    what="MISSING"
  elif [[ $got =~ $want ]]; then
    echo "ok       $name: $got"
    return
  else
    what="WRONG VERSION (want $want)"
  fi
  if [ "$required" = 1 ]; then
    echo "ERROR    $name: $what ${got:+($got) }- $hint"
    rc=1
  else
    echo "optional $name: $what ${got:+($got) }- $hint"
  fi
}
first() { command -v "$1" > /dev/null 2>&1 && "$@" 2>&1 | head -n 1; }

check verilator 1 '^Verilator 5\.052' "$(first verilator --version)" \
  "Verilator 5.052 must be first on PATH (an older one in /usr/bin fails make lint on SVA \
sequences); build it from https://github.com/verilator/verilator at tag v5.052"
check slang 1 '^slang version [0-9]+' "$(first slang --version)" \
  "slang (https://github.com/MikePopoloski/slang), the standalone driver"
check yosys 1 '^Yosys 0\.(69|[7-9][0-9])' "$(first yosys -V)" \
  "Yosys 0.69 or later with the read_slang front end (OSS CAD Suite or a yosys-slang build)"
if command -v yosys > /dev/null 2>&1; then
  if yosys -p 'help read_slang' > /dev/null 2>&1; then
    echo "ok       yosys read_slang"
  else
    echo "ERROR    yosys read_slang: MISSING - build Yosys with the yosys-slang plugin"
    rc=1
  fi
fi
for v in verible-verilog-format verible-verilog-syntax verible-verilog-lint; do
  check "$v" 1 '.+' "$(first "$v" --version)" \
    "Verible (https://github.com/chipsalliance/verible), release binaries"
done
check gcc 1 '^gcc .* 1[2-9]\.' "$(first gcc --version)" "Debian package gcc (12 or later)"
check clang-14 1 'clang version 14\.' "$(first clang-14 --version)" \
  "Debian package clang-14 (make lint compiles sw/ for RV32 and Cortex-M0)"
check python3 1 '^Python 3\.(9|1[0-9])' "$(first python3 --version)" \
  "Debian packages python3 and python3-venv; make lint-regs also needs PyPI reachable for \
the pinned PeakRDL packages of rtl/regs/requirements.txt (or a local mirror in pip.conf)"
if command -v python3 > /dev/null 2>&1 && ! python3 -c 'import venv, ensurepip' 2> /dev/null; then
  echo "ERROR    python3 venv: MISSING - Debian package python3-venv"
  rc=1
fi
check sby 0 '.+' "$(first sby --help)" "SymbiYosys, for make formal (OSS CAD Suite)"
check eqy 0 '.+' "$(first eqy --help)" "eqy, for the equivalence rows of make mutants"
check ccache 0 '^ccache version' "$(first ccache --version)" \
  "Debian package ccache (shortens the test builds; .ci/run installs it)"
exit $rc
