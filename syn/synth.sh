#!/usr/bin/env bash
# Hierarchical synthesis and slow-corner timing
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build_dir=${1:-build/synth}
build=${2:-default}
mkdir -p "${build_dir}"
build_dir=$(cd "${build_dir}" && pwd)
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "${FLOW_HOME}/Makefile" ]; then
  echo "synth: FAILED, FLOW_HOME does not point at the OpenROAD flow scripts"
  exit 1
fi

# Pick the default build, the layout build or the logic BIST build
sta_script=syn/sta.tcl
sdc="${root}/syn/constraint.sdc"
case "${build}" in
  default)
    config="${root}/syn/config_synth.mk"
    top=rl_top
    ;;
  lbist)
    config="${root}/syn/lbist_config.mk"
    top=rl_lbist_top
    sta_script=syn/lbist_sta.tcl
    sdc="${root}/syn/lbist_constraint.sdc"
    ;;
  pnr)
    config="${root}/syn/config.mk"
    top=rl_pnr_top
    ;;
  *)
    echo "synth: FAILED, unknown build ${build}"
    exit 1
    ;;
esac
flow=(make --no-print-directory -f "${FLOW_HOME}/Makefile"
  DESIGN_CONFIG="${config}" WORK_HOME="${build_dir}" SYNTH_HIERARCHICAL=1)

# Synthesize with the flow's own Yosys step, unit hierarchy kept
echo "synth: yosys on ${top}, ${build} build (log in ${build_dir}/flow.log)"
start=$(date +%s)
if ! "${flow[@]}" synth >"${build_dir}/flow.log" 2>&1; then
  tail -20 "${build_dir}/flow.log"
  echo "synth: FAILED, no netlist"
  exit 1
fi
echo "synth: yosys took $((($(date +%s) - start) / 60)) minutes"
results=$("${flow[@]}" print-RESULTS_DIR | sed 's/^RESULTS_DIR: //')
if grep -rq "Driver-driver conflict" "${build_dir}/logs"; then
  echo "synth: FAILED, Yosys resolved a net with two drivers"
  exit 1
fi
netlist="${results}/1_2_yosys.v"
if [ ! -s "${netlist}" ]; then
  echo "synth: FAILED, ${netlist} missing"
  exit 1
fi

# Count cells and flops per unit
reports=$("${flow[@]}" print-REPORTS_DIR | sed 's/^REPORTS_DIR: //')
echo "synth: cells and flops per unit"
if ! python3 syn/unit_report.py "${reports}/synth_stat.txt" "${top}" | tee "${build_dir}/units.txt"; then
  echo "synth: FAILED, no unit statistics"
  exit 1
fi

# Time the netlist at the slow corner
echo "synth: OpenSTA at the slow corner"
libs=$("${flow[@]}" print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
timing_failed=0
if ! RL_LIBS="${libs}" RL_NETLIST="${netlist}" RL_TOP="${top}" \
  RL_SDC="${sdc}" \
  sta -no_init -no_splash -exit "${sta_script}" >"${build_dir}/sta.log" 2>&1; then
  if ! grep -q "^sta: FAILED" "${build_dir}/sta.log"; then
    tail -20 "${build_dir}/sta.log"
    echo "synth: FAILED, timing did not run"
    exit 1
  fi
  timing_failed=1
fi
if ! grep -q "^sta: worst setup slack" "${build_dir}/sta.log"; then
  tail -20 "${build_dir}/sta.log"
  echo "synth: FAILED, no slack reported"
  exit 1
fi

# Print the results
grep "^sta: cells\|^sta: flops" "${build_dir}/sta.log"
echo "synth: worst paths (report in ${build_dir}/sta.log)"
sed -n '/^sta: worst paths/,/^$/p' "${build_dir}/sta.log" | sed '1d;/^$/d'
grep "^sta: clock\|^sta: tester\|^sta: group\|^sta: worst setup slack\|^tns" "${build_dir}/sta.log"
if [ "${timing_failed}" -ne 0 ]; then
  echo "synth: FAILED, negative setup slack"
  exit 1
fi
echo "synth: done"
