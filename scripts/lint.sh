#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -uo pipefail
cd "$(dirname "$0")/.."
source scripts/builds.sh
mkdir -p build/lint

# Lint one build with both tools, quietly, into its own log
lint_build() {
  local build=$1
  local list top checkers waivers parameters
  local log="build/lint/${build}.log"
  local status=0
  if ! build_setup "${build}"; then
    echo "lint: ${build}: FAILED, unknown build"
    return 1
  fi
  local verilator_parameters=() slang_parameters=()
  local parameter
  for parameter in "${parameters[@]}"; do
    verilator_parameters+=("-G${parameter}")
    slang_parameters+=(-G "${parameter}")
  done
  if ! verilator --lint-only -Wall "${waivers}" -f "${list}" -f "${checkers}" \
    --top-module "${top}" "${verilator_parameters[@]}" >"${log}" 2>&1; then
    echo "lint: ${build}: verilator FAILED"
    status=1
  fi
  if ! slang --quiet -f "${list}" -f "${checkers}" --top "${top}" "${slang_parameters[@]}" \
    >>"${log}" 2>&1; then
    echo "lint: ${build}: slang FAILED"
    status=1
  fi
  if [ "${status}" -ne 0 ]; then
    grep -E "%(Error|Warning)|error:|warning:" "${log}" | head -20
    return 1
  fi
  echo "lint: ${build}: verilator -Wall and slang clean"
}

# Run the builds side by side
pids=()
for build in "$@"; do
  lint_build "${build}" &
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do
  wait "${pid}" || status=1
done

if [ "$#" -eq 0 ] || [ "${status}" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: all builds clean"
