#!/usr/bin/env bash
# Elaborate every shipped build in Yosys and look for latches, loops and bad nets
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/builds.sh
export TMPDIR=/tmp

# Latch cells of every kind
latches="t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u"

# The clock-gate wrapper holds the one intended latch, which keeps its enable steady while
# the gated clock is high. It is left out by its wire name inside that wrapper's source, so
# a latch anywhere else, or a second one in the wrapper, still fails.
clock_gate_latch="w:*.enable_latch %ci1 a:src=rtl/common/rl_clock_gate.sv:* %i"

mkdir -p build/elab
status=0
for build in "$@"; do
  if ! build_setup "${build}"; then
    echo "elab: ${build}: FAILED, unknown build"
    status=1
    continue
  fi
  log="build/elab/${build}.log"
  options=()
  for parameter in "${parameters[@]}"; do
    options+=(-G "${parameter}")
  done
  latch_check="select -assert-none ${latches}"
  if [ "${top}" = rl_lbist_top ]; then
    latch_check="${latch_check} ${clock_gate_latch} %d"
  fi
  echo "elab: ${build}"
  if ! yosys -q -l "${log}" -p "read_slang -f ${list} --top ${top} ${options[*]}; hierarchy -check -top ${top}; proc; flatten; opt_clean; check -assert; ${latch_check}" >/dev/null; then
    echo "elab: ${build}: FAILED (see ${log})"
    grep -E "Warning|ERROR|found and reported|Assertion" "${log}" | head -20 || true
    status=1
  else
    echo "elab: ${build}: no latch, loop, undriven or multiply driven net"
  fi
done

if [ "$#" -eq 0 ] || [ "${status}" -ne 0 ]; then
  echo "elab: FAILED"
  exit 1
fi
echo "elab: all builds clean"
