#!/usr/bin/env bash
# Usage: syn/pnr.sh VARIANT [BLOCKS [STEP]]
set -u
variant=${1:?variant}
step=${3:-finish}
units="data mshr wb xbar mem port part tagpipe glue"
if [ "$variant" = slc8 ]; then
  units="data mshr wb xbar_req xbar_rsp mem port part tagpipe glue"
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
export NUM_CORES=${NUM_CORES:-3}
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
    slice) echo "slc_slice syn/slice.f" ;;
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

failed=0
checked=()
for block in $blocks; do
  name="$variant $block"
  spec=$(block_top "$block") || fail "unknown block $block"
  set -- $spec
  top=$1
  filelist=$root/$2
  shift 2
  extra="$*"
  nickname=${block}_$variant
  config=$root/syn/pnr/$nickname/config.mk
  name="$variant $block ($top)"
  [ -f "$config" ] || fail "no configuration at $config"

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
    for unit in data mshr wb tagpipe glue; do
      unit_results=$root/build/pnr/${unit}_$variant/results/asap7/${unit}_$variant/base
      for view in $(block_top "$unit" | cut -d' ' -f1).lef 6_final.gds; do
        [ -f "$unit_results/$view" ] || fail "no view $unit_results/$view, lay out $unit first"
      done
    done
  fi

  flow() {
    make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$build" "$@"
  }

  # A block is checked after synthesis on every run. The check step goes on
  # to the next block when one fails and judges them all at the end. The
  # report step only times the routed block again.
  start=$SECONDS
  if [ "$step" = report ]; then
    log=$build/pnr_report.log
    echo "pnr $name: reporting the routed block again, log $log"
    flow do-6_report >"$log" 2>&1 || { tail -20 "$log"; fail "the final report stopped, see $log"; }
    python3 "$root/syn/pnr_report.py" --check "$root/build/pnr" "$nickname" || fail "the block does not pass"
    continue
  fi
  if [ "$block" != slice ]; then
    boundary_report=$reports/boundary.rpt
    rm -f "$boundary_report"
    checked+=("$nickname")
    log=$build/pnr_synth.log
    echo "pnr $name: running the flow to synth, log $log"
    if ! flow synth >"$log" 2>&1; then
      tail -20 "$log"
      [ "$step" = check ] || fail "the flow stopped before synth was done, see $log"
      echo "pnr $name: FAIL, the flow stopped before synth was done, see $log"
      failed=1
      continue
    fi
    boundary || failed=1
    [ "$step" = check ] && continue
  fi

  log=$build/pnr_$step.log
  echo "pnr $name: running the flow to $step, log $log"
  if ! flow "$step" >"$log" 2>&1; then
    tail -20 "$log"
    fail "the flow stopped before $step was done, see $log"
  fi
  minutes=$(((SECONDS - start) / 60))

  if [ "$step" != finish ]; then
    echo "pnr $name: PASS, $step done in $minutes min, results in $results"
    continue
  fi

  if [ "$block" != slice ]; then
    if ! flow generate_abstract >"$build/pnr_abstract.log" 2>&1; then
      tail -20 "$build/pnr_abstract.log"
      fail "no abstract, see $build/pnr_abstract.log"
    fi
  fi

  python3 "$root/syn/pnr_report.py" --check "$root/build/pnr" "$nickname" || fail "incomplete reports in $reports"
  echo "pnr $name: done in $minutes min, results in $results"
done

if [ "$step" = check ]; then
  name=$variant
  echo
  python3 "$root/syn/pnr_report.py" --boundary "$root/build/pnr" "${checked[@]}" || failed=1
  [ "$failed" -eq 0 ] || fail "boundary check"
fi
