#!/usr/bin/env bash
# Usage: dv/gate/gate.sh VARIANT [NETLIST]
set -u
variant=${1:?variant}
netlist=${2:-}
seed=${SEED:-11}
jobs=${TEST_JOBS:-2}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/gate/$variant
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cd "$root"

fail() {
  echo "gate $variant: FAIL, $1"
  exit 1
}

case $variant in
  slc2) params="2 1 0"; defines="+define+SLC_VARIANT_SLC2" ;;
  slc8) params="4 3 1"; defines="" ;;
  *) fail "unknown variant" ;;
esac
[ -n "${FLOW_HOME:-}" ] && [ -d "$cells" ] || fail "FLOW_HOME does not point to the flow"
command -v verilator >/dev/null || fail "verilator not found"

# NETLIST
# The routed slice if there is one, else the slice layout's synthesis netlist.
if [ -z "$netlist" ]; then
  results=$root/build/pnr/slice_$variant/results/asap7/slice_$variant/base
  for candidate in 6_final.v 1_2_yosys.v; do
    if [ -f "$results/$candidate" ]; then
      netlist=$results/$candidate
      break
    fi
  done
fi
[ -n "$netlist" ] && [ -f "$netlist" ] || fail "no slice netlist, run make pnr or name one"
mkdir -p "$build"
echo "gate $variant: slice netlist $netlist"

# The netlist has no parameters, so the slice instance's overrides are given
# somewhere to land and checked against the variant it was built for.
read -r ports bits stamp <<<"$params"
perl -0pe '
  s/^module slc_slice\s*\(/module slc_slice #(parameter int unsigned NUM_PORTS = 0, parameter int unsigned SLICE_BITS = 0, parameter bit HAS_STAMP = 0) (/m or die "no module slc_slice\n";
  s/endmodule\s*\z/  initial if (NUM_PORTS != '"$ports"' || SLICE_BITS != '"$bits"' || HAS_STAMP != '"$stamp"')\n    \$fatal(1, "slice netlist built for other parameters");\nendmodule\n/ or die "no endmodule\n";
' "$netlist" >"$build/slc_slice_netlist.v" || fail "netlist $netlist is not a flat slc_slice"

# The bench's back doors reach into the RTL slice's RAMs, which the netlist
# does not have. The gate bench gets a copy without them that stops on use.
mkdir -p "$build/include"
awk '
  /begin : gen_backdoor/ { skip = 1; found = 1
    print "  always @(negedge clk) if (bd_request) $fatal(1, \"no back door into the slice netlist\");"
    next }
  skip && /^  end$/ { skip = 0; next }
  !skip { print }
  END { exit !found }
' dv/top/tb_maint_tasks.svh >"$build/include/tb_maint_tasks.svh" || fail "back doors not found in the bench"

# CELL MODELS
# The combinational files carry the sequential primitives that Verilator
# cannot read. The guards skip them, and the flops come from the flow's
# Verilator models and our own for the asynchronous reset flop.
udp_guards=""
for udp in $(sed -n 's/^`define \(_udp_def_altos_[a-z0-9_]*\)$/\1/p' "$cells"/asap7sc7p5t_SIMPLE_RVT_*.v | sort -u); do
  udp_guards="$udp_guards +define+$udp"
done
cell_files="$cells/asap7sc7p5t_AO_RVT_TT_201020.v $cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v
  $cells/asap7sc7p5t_OA_RVT_TT_201020.v $cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
  $cells/dff.v $cells/empty.v dv/gate/slc_gate_flops.v"

# BUILD
obj=$build/tb_top
start=$SECONDS
echo "gate $variant: building the bench, log $obj.build.log"
if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --build-jobs "$jobs" \
     -CFLAGS -O1 $defines $udp_guards -I"$build/include" -I"$root/rtl/include" -I"$root/dv/top" \
     -Mdir "$obj" -o sim rtl/lint/verilator.vlt -f dv/gate/gate_tb.f $cell_files "$build/slc_slice_netlist.v" \
     --top-module tb_top >"$obj.build.log" 2>&1; then
  tail -20 "$obj.build.log"
  fail "build failed, see $obj.build.log"
fi
echo "gate $variant: built in $((SECONDS - start)) s"

# RUNS
status=0
for test in smoke random_mix; do
  log=$build/$test.log
  start=$SECONDS
  timeout 3600 "$obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" +test="$test" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^RESULT: PASS' "$log" && ! grep -q '%Error\|RESULT: FAIL' "$log"; then
    echo "PASS gate $variant $test seed $seed ($((SECONDS - start)) s)"
  else
    echo "FAIL gate $variant $test seed $seed, see $log"
    grep -m 3 '^ERROR\|%Error\|%Fatal\|RESULT: FAIL' "$log" | sed 's/^/  /'
    status=1
  fi
done
exit $status
