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

# Expand a file list into absolute paths: -f lines are relative to the
# repository root, -F lines and the files inside them to their own list.
files=()
incdirs=()
expand() {
  local list=$1 base=$2 line path
  [ -f "$list" ] || fail "file list $list not found"
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case $line in
      +incdir+*) path=${line#+incdir+}; [[ $path = /* ]] || path=$base/$path; incdirs+=("$path") ;;
      -F\ *) path=${line#-F }; [[ $path = /* ]] || path=$base/$path; expand "$path" "$(dirname "$path")" ;;
      -f\ *) path=${line#-f }; [[ $path = /* ]] || path=$root/$path; expand "$path" "$root" ;;
      *) [[ $line = /* ]] || line=$base/$line; files+=("$line") ;;
    esac
  done <"$list"
}
expand "$root/$filelist" "$root"

export SLC_TOP=$top
export SLC_VERILOG_FILES="${files[*]}"
export SLC_INCLUDE_DIRS="${incdirs[*]}"
export SLC_SYN_DIR=$root/syn
export SLC_KEEP_MODULES=""
[ "$top" = "slc_top_$variant" ] && SLC_KEEP_MODULES="slc_slice slc_port slc_xbar slc_mem slc_part slc_csr"
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

if ! make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" synth \
     >"$build/synth.log" 2>&1; then
  tail -20 "$build/synth.log"
  fail "flow synthesis failed, see $build/synth.log"
fi

report=$(find "$build/reports" -path "*/$top/*" -name synth_stat.txt | head -1)
[ -n "$report" ] || fail "no synthesis report"
echo "synth $variant ($top): PASS, report $report"
grep -E "Chip area|cells$" "$report" | head -5
