#!/usr/bin/env bash
# Usage: syn/elab.sh VARIANT [TOP FILELIST]
set -u
variant=${1:?variant}
top=${2:-slc_top_$variant}
filelist=${3:-rtl/$variant.f}
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/syn/elab_$variant
log=$build/$top.log
mkdir -p "$build"
cd "$root"

fail() {
  echo "elab $variant ($top): FAIL, $1"
  exit 1
}

for tool in slang yosys; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

defines="-D SYNTHESIS"
[ "$variant" = slc2 ] && defines="$defines -D SLC_VARIANT_SLC2"

# Analysis pass: slang finds variables and nets that nothing drives and latches
# inferred from always_comb, which the Yosys import turns into constants and loops.
if ! slang -q $defines -f "$filelist" syn/asap7_macros.v --top "$top" \
     -Werror=unassigned-variable -Werror=undriven-net -Werror=inferred-latch \
     -Werror=empty-input-connection >"$build/$top.slang.log" 2>&1; then
  cat "$build/$top.slang.log" | head -20
  fail "slang reported errors, see $build/$top.slang.log"
fi

# Netlist checks. Memories above the flop limit are macros, read as black boxes.
script="read_slang $defines --ignore-assertions --top $top -f $filelist syn/asap7_macros.v
hierarchy -check -top $top
proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
stat"

if ! yosys -q -l "$log" -p "$script" >/dev/null 2>&1; then
  grep -E "ERROR|Warning" "$log" | head -20
  fail "yosys checks failed, see $log"
fi

cells=$(grep -E "^\s+[0-9]+ +cells$" "$log" | tail -1 | awk '{print $1}')
macros=$(grep -E "^\s+[0-9]+ +fake(ram|regfile)" "$log" | tail -20 | awk '{sum += $1} END {print sum + 0}')
echo "elab $variant ($top): PASS, no latch, loop, undriven or multiply driven net; ${cells:-?} cells, $macros macros"
