#!/usr/bin/env bash
# Usage: syn/sta.sh VARIANT [TOP]
set -u
variant=${1:?variant}
top=${2:-slc_top_$variant}
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/syn/synth_$variant
netlist=$build/results/asap7/$top/base/1_2_yosys.v
reports=$build/reports/asap7/$top/base
cd "$root"

fail() {
  echo "sta $variant ($top): FAIL, $1"
  exit 1
}

command -v sta >/dev/null || fail "sta not found"
[ -f "$netlist" ] || fail "no netlist at $netlist"

# The libraries are the ones the flow mapped to, slow corner first.
libs=$(SLC_TOP=$top SLC_SYN_DIR=$root/syn make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
         WORK_HOME="$build" print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: *//p')
[ -n "$libs" ] || fail "the flow did not name its libraries"

export SLC_LIBS=$libs
export SLC_NETLIST=$netlist
export SLC_TOP=$top
export SLC_SDC=$root/syn/constraints.sdc
export SLC_STA_RESULT=$reports/sta_summary.txt
export SLC_STA_ENDPOINTS=$reports/sta_endpoints.txt
export SLC_STA_PATHS=$reports/sta_paths.txt
rm -f "$SLC_STA_RESULT" "$SLC_STA_ENDPOINTS" "$SLC_STA_PATHS"

if ! sta -no_splash -exit syn/sta.tcl >"$reports/sta.log" 2>&1; then
  tail -20 "$reports/sta.log"
  fail "sta stopped, see $reports/sta.log"
fi
if grep -q "^Error" "$reports/sta.log"; then
  grep "^Error" "$reports/sta.log" | head -5
  fail "sta reported errors, see $reports/sta.log"
fi
for report in "$SLC_STA_RESULT" "$SLC_STA_ENDPOINTS" "$SLC_STA_PATHS"; do
  [ -s "$report" ] || fail "missing report $report"
done

# SUMMARY
# One row per kept module, with the worst of its instances.
awk -v name="sta $variant ($top)" '
  $1 == "wns" && NF == 2 { wns = $2; next }
  $1 == "tns" && NF == 2 { tns = $2; next }
  $1 == "endpoints" && NF == 2 { count = $2; next }
  $1 == "path" && NF == 6 {
    if (!($2 in slack) || $3 < slack[$2]) {
      slack[$2] = $3; depth[$2] = $4; path[$2] = $5 " -> " $6
    }
    next
  }
  { print name ": FAIL, unparsed line: " $0; bad = 1; exit 1 }
  END {
    if (bad) exit 1
    if (wns == "" || tns == "" || count == "" || length(slack) == 0) {
      print name ": FAIL, incomplete timing summary"; exit 1
    }
    printf "%s: worst setup slack %s ps, total negative slack %s ps, %s failing endpoints\n",
           name, wns, tns, count
    printf "  %-20s %8s %6s  %s\n", "module", "slack", "depth", "worst path"
    fflush()
    for (module in slack) {
      printf "  %-20s %8s %6s  %s\n", module, slack[module], depth[module], path[module] | "sort -k2,2n"
    }
    close("sort -k2,2n")
  }
' "$SLC_STA_RESULT" || exit 1
echo "  reports in $reports"
