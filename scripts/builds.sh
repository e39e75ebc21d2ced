#!/usr/bin/env bash
# Shipped builds of both blocks, sourced by the lint and elaboration scripts

# Set list, parameters, top, checkers and waivers for one build name
build_setup() {
  local build=$1
  parameters=()
  case "${build}" in
    lbist_wide)
      # Eight chains on sixteen channels each way leave bypass outputs without a path
      list=rtl/rl_lbist_default.f
      parameters=(NUM_CHAIN=8 NUM_SCAN_IN=16 NUM_SCAN_OUT=16 NUM_DOMAIN=3)
      ;;
    *)
      list="rtl/rl_${build}.f"
      ;;
  esac
  if [[ "${build}" == lbist_* ]]; then
    top=rl_lbist_top
    checkers=rtl/rl_lbist_checkers.f
    waivers=lint/lbist_waivers.vlt
  else
    top=rl_top
    checkers=rtl/rl_checkers.f
    waivers=lint/verilator_waivers.vlt
  fi
  if [ ! -f "${list}" ]; then
    echo "build ${build}: file list ${list} not found"
    return 1
  fi
}
