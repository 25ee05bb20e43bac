#!/usr/bin/env bash
# Usage: syn/pnr.sh VARIANT [BLOCKS [STEP]]
set -u
variant=${1:?variant}
step=${3:-finish}
units="wb glue part mem xbar port mshr tagpipe data"
if [ "$variant" = slc8 ]; then
  units="wb glue part mem xbar_req xbar_rsp port mshr tagpipe data"
fi
if [ "$step" = check ]; then
  blocks=${2:-$units}
else
  blocks=${2:-$units slice}
fi
root=$(cd "$(dirname "$0")/.." && pwd)
name=$variant
cd "$root"

fail() {
  echo "pnr $name: FAIL, $1"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point to the flow"
for tool in yosys openroad sta python3 bc; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
case $step in
  check | synth | floorplan | place | cts | grt | route | finish | report) ;;
  *) fail "unknown step $step" ;;
esac

source "$root/syn/filelist.sh"

export SLC_PNR_DIR=$root/syn/pnr
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# BLOCKS
# Each block is one unit of the variant, or several units under a layout
# wrapper, at full size. The slice is assembled from the abstracts of its
# units. The slc8 crossbar is too large for one run, so it is laid out as its
# request and response switches, each at full width.
block_top() {
  case $1 in
    data) echo "slc_data syn/slice.f" ;;
    mshr) echo "slc_mshr syn/slice.f" ;;
    wb) echo "slc_wb syn/slice.f" ;;
    tagpipe) echo "slc_tagpipe syn/slice.f" ;;
    glue) echo "slc_slice_glue syn/slice.f" ;;
    port) echo "slc_port rtl/$variant.f" ;;
    xbar) echo "slc_xbar rtl/$variant.f" ;;
    xbar_req) echo "slc_xbar_req rtl/$variant.f" ;;
    xbar_rsp) echo "slc_xbar_rsp rtl/$variant.f" ;;
    mem) echo "slc_mem rtl/$variant.f" ;;
    part) echo "slc_part_csr rtl/$variant.f syn/pnr/wrap/slc_part_csr.sv" ;;
    slice) echo "slc_slice syn/slice.f syn/asap7_macros.v" ;;
    *) return 1 ;;
  esac
}

# BOUNDARY CHECK
# OpenSTA times the synthesized block with the unit SDC at the slow corner.
# The report lists every output that an input reaches within the cycle and
# every failing setup path, and pnr_report.py judges it.
boundary() {
  local libs log=$build/pnr_boundary.log
  libs=$(flow -s print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: *//p')
  [ -n "$libs" ] || { echo "pnr $name: FAIL, the flow did not name its libraries"; return 1; }
  echo "pnr $name: boundary check, log $log"
  SLC_LIBS=$libs SLC_NETLIST=$results/1_2_yosys.v SLC_BOUNDARY_REPORT=$boundary_report DESIGN_NAME=$top \
    sta -no_splash -exit "$root/syn/pnr/boundary.tcl" >"$log" 2>&1
  if grep -q "^Error" "$log"; then
    grep "^Error" "$log" | head -5
    echo "pnr $name: FAIL, OpenSTA stopped, see $log"
    return 1
  fi
}

# RUNS
# A block that fails is reported and the run goes on with the others, so one
# run judges every block, and it fails at the end if any block did. Units run
# one at a time on every core, because the detailed router of the tag
# pipeline alone takes over 15 GB. PNR_JOBS runs more at once, each on its
# share of the cores. The slice waits for all of them, because it places
# their abstracts.
block_failed() {
  echo "pnr $name: FAIL, $1"
}

run_block() {
  local block=$1
  local spec
  name="$variant $block"
  spec=$(block_top "$block") || { block_failed "unknown block"; return 1; }
  set -- $spec
  top=$1
  filelist=$root/$2
  shift 2
  extra="$*"
  nickname=${block}_$variant
  config=$root/syn/pnr/$nickname/config.mk
  name="$variant $block ($top)"
  [ -f "$config" ] || { block_failed "no configuration at $config"; return 1; }

  files=()
  incdirs=()
  expand "$filelist" "$root"
  for file in $extra; do
    files+=("$root/$file")
  done

  build=$root/build/pnr/$nickname
  results=$build/results/asap7/$nickname/base
  reports=$build/reports/asap7/$nickname/base
  logs=$build/logs/asap7/$nickname/base
  mkdir -p "$build"

  export SLC_TOP=$top
  export SLC_VARIANT=$variant
  export SLC_NICKNAME=$nickname
  export SLC_VERILOG_FILES="${files[*]}"
  export SLC_INCLUDE_DIRS="${incdirs[*]}"
  export SLC_UNITS_DIR=$root/build/pnr

  # The slice places its units as macros from their abstracts.
  if [ "$block" = slice ]; then
    missing=
    unit_libs=()
    for unit in data mshr wb tagpipe glue; do
      unit_results=$root/build/pnr/${unit}_$variant/results/asap7/${unit}_$variant/base
      unit_top=$(block_top "$unit" | cut -d' ' -f1)
      for view in $unit_top.lef ${unit_top}_WC.lib 6_final.gds; do
        [ -f "$unit_results/$view" ] || { missing+=" $unit"; break; }
      done
      unit_libs+=("$unit_results/${unit_top}_WC.lib")
    done
    if [ -n "$missing" ]; then
      block_failed "no abstract of$missing, lay out the units first"
      return 1
    fi

    # The flow's synthesis cannot take the units' parameters, so the slice
    # netlist of units and wires is written here and handed to the flow.
    export SLC_UNIT_LIBS="${unit_libs[*]}"
    export SLC_SLICE_PARAMS=$(sed -n "s/^SLICE_PARAMS_$variant *= *//p" "$root/syn/slice_params.mk")
    export SLC_SLICE_NETLIST=$build/slc_slice.v
    log=$build/pnr_netlist.log
    echo "pnr $name: writing the slice netlist, log $log"
    if ! yosys -c "$root/syn/pnr/slice_netlist.tcl" >"$log" 2>&1; then
      tail -20 "$log"
      block_failed "no slice netlist, see $log"
      return 1
    fi
  fi

  flow() {
    make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$build" "$@"
  }

  # A block is checked after synthesis on every run, and the check step
  # judges all of them at the end. The report step only times the routed
  # block again.
  start=$SECONDS
  if [ "$step" = report ]; then
    log=$build/pnr_report.log
    echo "pnr $name: reporting the routed block again, log $log"
    if ! flow do-6_report >"$log" 2>&1; then
      tail -20 "$log"
      block_failed "the final report stopped, see $log"
      return 1
    fi
    python3 "$root/syn/pnr_report.py" --check "$root/build/pnr" "$nickname" && return 0
    block_failed "the block does not pass"
    return 1
  fi
  if [ "$block" != slice ]; then
    boundary_report=$reports/boundary.rpt
    rm -f "$boundary_report"
    log=$build/pnr_synth.log
    echo "pnr $name: running the flow to synth, log $log"
    if ! flow synth >"$log" 2>&1; then
      tail -20 "$log"
      block_failed "the flow stopped before synth was done, see $log"
      return 1
    fi
    if [ "$step" = check ]; then
      boundary
      return
    fi
    boundary
  fi

  log=$build/pnr_$step.log
  echo "pnr $name: running the flow to $step, log $log"
  if ! flow "$step" >"$log" 2>&1; then
    tail -20 "$log"
    block_failed "the flow stopped before $step was done, see $log"
    return 1
  fi
  minutes=$(((SECONDS - start) / 60))

  if [ "$step" != finish ]; then
    echo "pnr $name: PASS, $step done in $minutes min, results in $results"
    return 0
  fi

  if [ "$block" != slice ] && ! flow generate_abstract >"$build/pnr_abstract.log" 2>&1; then
    tail -20 "$build/pnr_abstract.log"
    block_failed "no abstract, see $build/pnr_abstract.log"
    return 1
  fi

  if python3 "$root/syn/pnr_report.py" --check "$root/build/pnr" "$nickname"; then
    echo "pnr $name: PASS, done in $minutes min, results in $results"
    return 0
  fi
  block_failed "the block does not pass or its reports are incomplete, see $reports"
  return 1
}

jobs=${PNR_JOBS:-1}
[ -n "${NUM_CORES:-}" ] || NUM_CORES=$(($(nproc) / jobs > 0 ? $(nproc) / jobs : 1))
export NUM_CORES

declare -A running=()
failed=()
finish_one() {
  local pid status
  wait -n -p pid "${!running[@]}"
  status=$?
  [ "$status" -eq 0 ] || failed+=("${running[$pid]}")
  unset "running[$pid]"
}

checked=()
for block in $blocks; do
  [ "$block" = slice ] && continue
  checked+=("${block}_$variant")
  while [ ${#running[@]} -ge "$jobs" ]; do finish_one; done
  run_block "$block" &
  running[$!]=$block
done
while [ ${#running[@]} -gt 0 ]; do finish_one; done
if [[ " $blocks " == *" slice "* ]]; then
  run_block slice || failed+=(slice)
fi

name=$variant
if [ "$step" = check ]; then
  echo
  python3 "$root/syn/pnr_report.py" --boundary "$root/build/pnr" "${checked[@]}" || fail "boundary check"
fi
[ ${#failed[@]} -eq 0 ] || fail "blocks that do not pass: ${failed[*]}"
echo "pnr $name: PASS, blocks: $(echo $blocks)"
