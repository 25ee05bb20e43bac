#!/usr/bin/env bash
# Usage: syn/synth.sh VARIANT [TOP FILELIST]
set -u
variant=${1:?variant}
top=${2:-slc_top_$variant}
filelist=${3:-rtl/$variant.f}
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/syn/synth_$variant
mkdir -p "$build"
cd "$root"

fail() {
  echo "synth $variant ($top): FAIL, $1"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point to the flow"
command -v yosys >/dev/null || fail "yosys not found"

files=()
incdirs=()
source "$root/syn/filelist.sh"
expand "$root/$filelist" "$root"

export SLC_TOP=$top
export SLC_VARIANT=$variant
export SLC_VERILOG_FILES="${files[*]}"
export SLC_INCLUDE_DIRS="${incdirs[*]}"
export SLC_SYN_DIR=$root/syn

# KEPT UNITS
# The whole design keeps its top-level units and synthesizes the slice once for
# all its instances. A slice alone keeps its own units, so that the report
# gives the cells of each.
SLC_KEEP_MODULES=""
SLC_SHARED_MODULES=""
case $top in
  slc_top_*)
    SLC_KEEP_MODULES="slc_slice slc_port slc_xbar slc_mem slc_part slc_csr"
    SLC_SHARED_MODULES="slc_slice" ;;
  slc_slice)
    SLC_KEEP_MODULES="slc_slice_req slc_maint slc_tagpipe slc_tagpipe_store slc_tagpipe_lookup slc_repl
      slc_tagpipe_decide slc_tagpipe_commit slc_tagpipe_setwr slc_tagpipe_fields slc_replay slc_excl slc_mshr slc_mshr_buf
      slc_mshr_mark slc_mshr_fill_queue slc_mshr_cam slc_mshr_state slc_mshr_serve slc_mshr_install slc_wb slc_data
      slc_data_array slc_data_group slc_data_opq slc_data_err slc_data_write slc_data_info slc_data_seq slc_slice_rsp
      slc_slice_ack slc_slice_err" ;;
esac
export SLC_KEEP_MODULES
export SLC_SHARED_MODULES
export SLC_DUMP_DIR=$build
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

log=$build/synth_$top.log
if ! make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" synth \
     >"$log" 2>&1; then
  tail -20 "$log"
  fail "flow synthesis failed, see $log"
fi

report=$build/reports/asap7/$top/base/synth_stat.txt
[ -f "$report" ] || fail "no synthesis report at $report"
cells=$(grep -E "^ +[0-9]+ +[0-9.E+-]+ +cells$" "$report" | tail -1 | awk '{print $1}')
area=$(grep -E "Chip area" "$report" | tail -1 | awk '{print $NF}')
[ -n "$cells" ] && [ -n "$area" ] || fail "cell count or area not found in $report"
echo "synth $variant ($top): PASS, $cells cells, $area um2, report $report"

bash "$root/syn/sta.sh" "$variant" "$top"
