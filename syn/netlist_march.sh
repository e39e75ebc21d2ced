#!/usr/bin/env bash
# March C- with injected faults on the layout-build netlist
set -euo pipefail
cd "$(dirname "$0")/.."
netlist=${1:?usage: netlist_march.sh NETLIST BUILD_DIR [JOBS]}
build_dir=${2:?usage: netlist_march.sh NETLIST BUILD_DIR [JOBS]}
jobs=${3:-2}
test_name=march_faults
seed=1
mkdir -p "${build_dir}"
build_dir=$(cd "${build_dir}" && pwd)
cells="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell"

if [ ! -s "${netlist}" ]; then
  echo "netlist march: FAILED, ${netlist} missing"
  exit 1
fi

# Replace the library flops, whose UDPs race under Verilator, by nonblocking models
seq_cells=$(ls "${cells}"/*SEQ*RVT*.v)
python3 syn/seq_models.py "${seq_cells}" "${build_dir}/seq_models.sv"
cell_files=($(ls "${cells}"/*RVT*.v | grep -v SEQ) "${build_dir}/seq_models.sv" "${cells}/empty.v")

# Build the testbench around the netlist, the cell models and the fault-injecting macro models
echo "netlist march: compiling ${netlist} with Verilator (log in ${build_dir}/build.log)"
packages=(rtl/common/rl_pkg.sv rtl/bira/rl_bira_pkg.sv rtl/ora/rl_ora_pkg.sv dv/tb/tb_cfg_pkg.sv)
models=(dv/model/*_pkg.sv $(ls dv/model/*.sv | grep -v '_pkg\.sv$'))
testbench=(dv/tb/tb_apb_bfm.sv dv/tb/tb_tap_bfm.sv dv/tb/tb_fuse_model.sv dv/tb/tb_stream_sink.sv
  dv/tb/tb_top.sv dv/tb/netlist/*.sv)
if ! verilator --binary --timing --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module tb_top -Wno-fatal -Wno-lint -Wno-style \
  +define+CFG_NETLIST +define+RL_NETLIST +incdir+dv/tb +incdir+dv/tests \
  -Mdir "${build_dir}/obj" -j "${jobs}" -o Vtb_top \
  -MAKEFLAGS "VM_PARALLEL_BUILDS=1 OPT_FAST=-O1 OPT_SLOW=-O1" \
  dv/tb/tb_config.vlt "${packages[@]}" "${models[@]}" "${testbench[@]}" "${netlist}" \
  "${cell_files[@]}" >"${build_dir}/build.log" 2>&1; then
  grep "%Error" "${build_dir}/build.log" | head -20 || tail -20 "${build_dir}/build.log"
  echo "netlist march: FAILED, compile"
  exit 1
fi

# Run the test and require its pass line
echo "netlist march: running ${test_name}, seed ${seed}"
set +e
(cd "${build_dir}" && ./obj/Vtb_top "+TEST=${test_name}" "+SEED=${seed}" "+seed=${seed}" \
  "+verilator+seed+${seed}" +verilator+rand+reset+2) >"${build_dir}/sim.log" 2>&1
code=$?
set -e
grep -i "march_c_faults\|diag_rs_faults\|^TEST " "${build_dir}/sim.log" | head -20
if [ "${code}" -ne 0 ] || ! grep -q "^TEST ${test_name} PASS$" "${build_dir}/sim.log"; then
  tail -20 "${build_dir}/sim.log"
  echo "netlist march: FAILED"
  exit 1
fi
echo "netlist march: PASS"
