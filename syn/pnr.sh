#!/usr/bin/env bash
# Reduced-build place and route, part by part, with the OpenROAD flow
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build_dir=${1:-build/pnr}
mkdir -p "${build_dir}"
build_dir=$(cd "${build_dir}" && pwd)
export TMPDIR=/tmp

# Parts in priority order, run a few at a time
parts=(${RL_PNR_PARTS:-mem ora bira access repair})
jobs=${RL_PNR_JOBS:-2}
cores=${NUM_CORES:-$(($(nproc) / jobs))}
if [ "${cores}" -lt 1 ]; then
  cores=1
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "${FLOW_HOME}/Makefile" ]; then
  echo "pnr: FAILED, FLOW_HOME does not point at the OpenROAD flow scripts"
  exit 1
fi
flow=(make --no-print-directory -f "${FLOW_HOME}/Makefile" DESIGN_CONFIG="${root}/syn/config.mk")
status=0

# Synthesize the whole wrapper with the unit hierarchy kept
synth=("${flow[@]}" WORK_HOME="${build_dir}/synth" SYNTH_HIERARCHICAL=1 NUM_CORES="${cores}")
log="${build_dir}/synth.log"
echo "pnr: synthesis of rl_pnr_top (log in ${log})"
start=$(date +%s)
if ! "${synth[@]}" synth >"${log}" 2>&1; then
  tail -20 "${log}"
  echo "pnr: FAILED in synthesis"
  exit 1
fi
echo "pnr: synthesis took $((($(date +%s) - start) / 60)) minutes"
results=$("${synth[@]}" print-RESULTS_DIR | sed 's/^RESULTS_DIR: //')
reports=$("${synth[@]}" print-REPORTS_DIR | sed 's/^REPORTS_DIR: //')
logs=$("${synth[@]}" print-LOG_DIR | sed 's/^LOG_DIR: //')
if grep -rq "Driver-driver conflict" "${logs}"; then
  echo "pnr: FAILED, Yosys resolved a net with two drivers"
  exit 1
fi
netlist="${results}/1_2_yosys.v"
python3 syn/unit_report.py "${reports}/synth_stat.txt" rl_pnr_top >"${build_dir}/units.txt" || {
  echo "pnr: FAILED, no unit statistics"
  exit 1
}
sed 's/^/pnr: /' "${build_dir}/units.txt"

# Check the whole netlist in simulation while the parts are laid out
(
  bash syn/netlist_reset.sh "${netlist}" "${build_dir}/netlist_reset" &&
    bash syn/netlist_march.sh "${netlist}" "${build_dir}/netlist_march" 2
) >"${build_dir}/netlist.log" 2>&1 &
netlist_job=$!

# Cut the parts out of the netlist
libs=$("${synth[@]}" print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
mkdir -p "${build_dir}/parts"
for part in "${parts[@]}"; do
  echo "pnr: cutting part ${part}"
  if ! RL_PART="${part}" RL_LIBS="${libs}" RL_NETLIST="${netlist}" \
    RL_OUT="${build_dir}/parts/rl_pnr_${part}.v" \
    yosys -q -l "${build_dir}/parts/${part}.log" -c syn/pnr_cut.tcl >/dev/null 2>&1; then
    tail -5 "${build_dir}/parts/${part}.log"
    echo "pnr: FAILED, part ${part} not cut"
    exit 1
  fi
done

# Lay out one part from the shared config and SDC
run_part() {
  local part=$1
  local work="${build_dir}/${part}"
  local part_flow=("${flow[@]}" WORK_HOME="${work}" RL_PART="${part}"
    RL_PART_NETLIST="${build_dir}/parts/rl_pnr_${part}.v" NUM_CORES="${cores}")
  local part_log="${work}/flow.log"
  local begin
  begin=$(date +%s)
  mkdir -p "${work}"
  rm -f "${work}/done"
  echo "pnr: ${part} started, ${cores} cores (log in ${part_log})"

  # Skip synthesis and run floorplan to finish in one make call
  if ! "${part_flow[@]}" finish >"${part_log}" 2>&1; then
    echo "pnr: ${part} FAILED in the flow after $((($(date +%s) - begin) / 60)) minutes"
    tail -5 "${part_log}" | sed "s/^/pnr: ${part}: /"
    return 1
  fi

  # Report the routed part at every corner
  if ! "${part_flow[@]}" RUN_SCRIPT="${root}/syn/pnr_report.tcl" \
    RUN_LOG_NAME_STEM=7_checks run >"${work}/checks.log" 2>&1; then
    echo "pnr: ${part} FAILED in the corner checks"
    return 1
  fi
  echo "$((($(date +%s) - begin) / 60))" >"${work}/minutes"
  echo "pnr: ${part} finished after $(cat "${work}/minutes") minutes"
}

# Run the parts with a bounded number at once
pending=("${parts[@]}")
running=()
while [ "${#pending[@]}" -gt 0 ] || [ "${#running[@]}" -gt 0 ]; do
  while [ "${#pending[@]}" -gt 0 ] && [ "${#running[@]}" -lt "${jobs}" ]; do
    run_part "${pending[0]}" &
    running+=($!)
    pending=("${pending[@]:1}")
  done
  wait -n "${running[@]}" || true
  still=()
  for job in "${running[@]}"; do
    if kill -0 "${job}" 2>/dev/null; then
      still+=("${job}")
    fi
  done
  running=("${still[@]}")
done

# Summarize every part, a missing report fails
corners=$("${flow[@]}" print-CORNERS | sed 's/^CORNERS: //')
summary_args=()
for part in "${parts[@]}"; do
  summary_args+=("${part}=${build_dir}/${part}")
done
python3 syn/pnr_summary.py "${corners}" "${summary_args[@]}" | tee "${build_dir}/summary.txt" ||
  status=1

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
