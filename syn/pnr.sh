#!/usr/bin/env bash
# Reduced-build place and route with the OpenROAD flow
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build_dir=${1:-build/pnr}
mkdir -p "${build_dir}"
build_dir=$(cd "${build_dir}" && pwd)
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "${FLOW_HOME}/Makefile" ]; then
  echo "pnr: FAILED, FLOW_HOME does not point at the OpenROAD flow scripts"
  exit 1
fi
flow=(make --no-print-directory -f "${FLOW_HOME}/Makefile"
  DESIGN_CONFIG="${root}/syn/config.mk" WORK_HOME="${build_dir}"
  NUM_CORES="$(nproc)")
log="${build_dir}/flow.log"
status=0

# Synthesize
echo "pnr: synthesis of rl_pnr_top (log in ${log})"
if ! "${flow[@]}" synth >"${log}" 2>&1; then
  tail -20 "${log}"
  echo "pnr: FAILED in synthesis"
  exit 1
fi
results=$("${flow[@]}" print-RESULTS_DIR | sed 's/^RESULTS_DIR: //')
reports=$("${flow[@]}" print-REPORTS_DIR | sed 's/^REPORTS_DIR: //')
logs=$("${flow[@]}" print-LOG_DIR | sed 's/^LOG_DIR: //')
if grep -rq "Driver-driver conflict" "${logs}"; then
  echo "pnr: FAILED, Yosys resolved a net with two drivers"
  exit 1
fi
grep -m1 "cells$" "${reports}/synth_stat.txt" | awk '{print "pnr: synthesized cells " $1}'

# Check the netlist in simulation while the layout runs
netlist="${results}/1_2_yosys.v"
(
  bash syn/netlist_reset.sh "${netlist}" "${build_dir}/netlist_reset" &&
    bash syn/netlist_march.sh "${netlist}" "${build_dir}/netlist_march" 2
) >"${build_dir}/netlist.log" 2>&1 &
netlist_job=$!

# Run the layout stages
for stage in floorplan place cts route finish; do
  echo "pnr: ${stage}"
  if ! "${flow[@]}" "${stage}" >>"${log}" 2>&1; then
    tail -20 "${log}"
    echo "pnr: FAILED in ${stage}"
    wait "${netlist_job}" || true
    exit 1
  fi
done

# Report the routed design at every corner
echo "pnr: checks at $("${flow[@]}" print-CORNERS | sed 's/^CORNERS: //')"
if ! "${flow[@]}" RUN_SCRIPT="${root}/syn/pnr_report.tcl" \
  RUN_LOG_NAME_STEM=7_checks run >"${build_dir}/checks.log" 2>&1; then
  tail -20 "${build_dir}/checks.log"
  status=1
fi
corners=$("${flow[@]}" print-CORNERS | sed 's/^CORNERS: //')
python3 syn/pnr_summary.py "${reports}" "${logs}" "${corners}" || status=1

# Collect the netlist checks
if ! wait "${netlist_job}"; then
  status=1
fi
grep "^netlist" "${build_dir}/netlist.log" || status=1

if [ "${status}" -ne 0 ]; then
  echo "pnr: FAILED"
  exit 1
fi
echo "pnr: PASS"
