#!/usr/bin/env bash
# Usage: syn/pnr.sh VARIANT [BLOCKS [STEP [TOP FILELIST]]]
set -u
variant=${1:?variant}
blocks=${2:-slice top}
step=${3:-finish}
override_top=${4:-}
override_filelist=${5:-}
root=$(cd "$(dirname "$0")/.." && pwd)
name=$variant
cd "$root"

fail() {
  echo "pnr $name: FAIL, $1"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point to the flow"
for tool in yosys openroad python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
case $step in
  synth | floorplan | place | cts | grt | route | finish) ;;
  *) fail "unknown step $step" ;;
esac
if [ -n "$override_top" ] && [ -z "$override_filelist" ]; then
  fail "a top module needs its file list"
fi

source "$root/syn/filelist.sh"

export SLC_PNR_DIR=$root/syn/pnr
export NUM_CORES=${NUM_CORES:-4}
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

for block in $blocks; do
  case $block in
    slice) top=slc_slice; filelist=syn/slice.f ;;
    top) top=slc_top_$variant; filelist=rtl/$variant.f ;;
    *) fail "unknown block $block" ;;
  esac
  config=$root/syn/pnr/${block}_$variant/config.mk
  nickname=${block}_$variant
  if [ -n "$override_top" ]; then
    top=$override_top
    filelist=$override_filelist
    nickname=${nickname}_$top
  fi
  name="$variant $block ($top)"
  [ -f "$config" ] || fail "no configuration at $config"
  [[ $filelist = /* ]] || filelist=$root/$filelist

  files=()
  incdirs=()
  expand "$filelist" "$root"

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

  # The top level places the slice as a macro from the slice run's abstract.
  export SLC_SLICE_DIR=$root/build/pnr/slice_$variant/results/asap7/slice_$variant/base
  if [ "$block" = top ]; then
    for view in slc_slice.lef slc_slice_WC.lib slc_slice_BC.lib 6_final.gds; do
      [ -f "$SLC_SLICE_DIR/$view" ] || fail "no slice view $SLC_SLICE_DIR/$view, lay out the slice first"
    done
  fi

  flow() {
    make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$build" "$@"
  }

  log=$build/pnr_$step.log
  echo "pnr $name: running the flow to $step, log $log"
  start=$SECONDS
  if ! flow "$step" >"$log" 2>&1; then
    tail -20 "$log"
    fail "the flow stopped before $step was done, see $log"
  fi
  minutes=$(((SECONDS - start) / 60))

  if [ "$step" != finish ]; then
    echo "pnr $name: PASS, $step done in $minutes min, results in $results"
    continue
  fi

  if [ "$block" = slice ] && [ -z "$override_top" ]; then
    if ! flow generate_abstract >"$build/pnr_abstract.log" 2>&1; then
      tail -20 "$build/pnr_abstract.log"
      fail "no abstract, see $build/pnr_abstract.log"
    fi
  fi

  python3 "$root/syn/pnr_report.py" "$reports" "$logs" "$results" || fail "incomplete reports in $reports"
  echo "pnr $name: PASS, routed in $minutes min, results in $results"
done
