#!/usr/bin/env bash
# Usage: run_tests.sh variant [seeds] [name pattern]
set -u
variant=${1:?variant}
read -r -a seeds <<<"${2:-11}"
filter=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
# A coverage run (dv/coverage.sh) passes its own build folder and Verilator flags
build_root=${SLC_BUILD:-$root/build}
build=$build_root/$variant
common=$build_root/common
coverage_flags=${SLC_COVERAGE:-}
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$build" "$common"
[ ${#seeds[@]} -gt 0 ] || { echo "no seed given"; echo "0 passed, 1 failed"; exit 1; }

# Known failing tests: bullets of the form "- ``name``: reason" in the known-issues list
mapfile -t known < <(sed -n 's/^- ``\([A-Za-z0-9_.-]*\)``.*/\1/p' "$root/doc/known_issues.rst" 2>/dev/null)
is_known() { local name; for name in "${known[@]}"; do [ "$name" = "$1" ] && return 0; done; return 1; }

# TEST LIST
names=(); benches=(); args=()
declare -A dir_of file_of top_of
while read -r spec; do
  tests_file=${spec%%:*}
  line=${spec#*:}
  read -r name variants top filelist plusargs <<<"$line"
  [[ ",$variants," == *",$variant,"* ]] || continue
  [ -n "$filter" ] && [[ "$name" != $filter ]] && continue
  dir=$(dirname "$tests_file")
  bench="$top@$dir/$filelist"
  names+=("$name"); benches+=("$bench"); args+=("${plusargs:-}")
  dir_of[$bench]=$dir; file_of[$bench]=$filelist; top_of[$bench]=$top
done < <(cd "$root" && grep -H -v '^\s*\(#\|$\)' dv/*/tests.txt dv/*/*/tests.txt 2>/dev/null)

if [ ${#names[@]} -eq 0 ]; then
  echo "no test ran for $variant"
  echo "0 passed, 1 failed"
  exit 1
fi

# BUILDS
# A bench whose own sources never read the variant define is built once and
# shared by both variants.
variant_free() {
  local bench=$1 sources
  grep -rqs 'SLC_VARIANT' "$root/rtl" && return 1
  sources=$(grep -o '^dv/[^ ]*' "$root/${dir_of[$bench]}/${file_of[$bench]}" | sed "s|^|$root/|")
  ! grep -qs 'SLC_VARIANT' $sources "$root/${dir_of[$bench]}"/*.svh
}

declare -A obj_of built
for bench in "${benches[@]}"; do
  [ -n "${obj_of[$bench]:-}" ] && continue
  hash=$(echo "${file_of[$bench]}" | md5sum | cut -c1-8)
  if variant_free "$bench"; then
    obj=$common/${top_of[$bench]}_$hash
    defines=""
  else
    obj=$build/${top_of[$bench]}_$hash
    defines=""
    [ "$variant" = "slc2" ] && defines="+define+SLC_VARIANT_SLC2"
  fi
  obj_of[$bench]=$obj
  echo "build ${top_of[$bench]} (${file_of[$bench]})"
  start=$SECONDS
  if verilator --binary --timing --assert --x-assign unique --x-initial unique \
       -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --build-jobs "$jobs" \
       -CFLAGS -O1 $defines $coverage_flags -I"$root/rtl/include" -Mdir "$obj" -o sim \
       "$root/rtl/lint/verilator.vlt" -f "$root/${dir_of[$bench]}/${file_of[$bench]}" --top-module "${top_of[$bench]}" \
       >"$obj.build.log" 2>&1; then
    built[$bench]=ok
    echo "  built in $((SECONDS - start)) s"
  else
    built[$bench]=fail
    echo "  build failed, see $obj.build.log"
    tail -20 "$obj.build.log"
  fi
done

# RUNS
# Tests run in parallel, up to one per core. Names that share a bench and
# plusargs share one run.
log_of() {
  if [ ${#seeds[@]} -eq 1 ]; then echo "$build/$1.log"; else echo "$build/seeds/$1.$2.log"; fi
}
[ ${#seeds[@]} -gt 1 ] && mkdir -p "$build/seeds"

declare -A run_log
for seed in "${seeds[@]}"; do
  for i in "${!names[@]}"; do
    bench=${benches[$i]}
    log=$(log_of "${names[$i]}" "$seed")
    rm -f "$log" "$log.rc"
    [ "${built[$bench]}" = ok ] || continue
    key="$bench ${args[$i]} $seed"
    [ -n "${run_log[$key]:-}" ] && continue
    run_log[$key]=$log
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    (
      cd "$root"
      start=$SECONDS
      timeout 900 "${obj_of[$bench]}/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +seed="$seed" ${args[$i]} ${coverage_flags:+"+verilator+coverage+file+$log.dat"} >"$log" 2>&1
      echo "$? $((SECONDS - start))" >"$log.rc"
    ) &
  done
done
wait

# RESULTS
passed=0; failed=0; known_failed=0; known_passed=0
failures=()
: >"$build/figures.txt"
for seed in "${seeds[@]}"; do
  for i in "${!names[@]}"; do
    name=${names[$i]}
    bench=${benches[$i]}
    log=$(log_of "$name" "$seed")
    label=$name
    [ ${#seeds[@]} -gt 1 ] && label="$name seed $seed"
    status=FAIL
    seconds=0
    if [ "${built[$bench]}" = ok ]; then
      first=${run_log["$bench ${args[$i]} $seed"]}
      [ "$first" != "$log" ] && cp "$first" "$log" && cp "$first.rc" "$log.rc"
      rc=1
      [ -f "$log.rc" ] && read -r rc seconds <"$log.rc"
      if [ "$rc" -eq 0 ] && grep -q '^RESULT: PASS' "$log" && ! grep -q '%Error\|RESULT: FAIL' "$log"; then
        status=PASS
      fi
      sed -n "s/^FIGURE /$name $variant seed $seed /p" "$log" >>"$build/figures.txt"
    fi
    if is_known "$name"; then
      if [ $status = PASS ]; then known_passed=$((known_passed + 1)); echo "KNOWN-ISSUE-PASS $label"
      else known_failed=$((known_failed + 1)); echo "KNOWN-ISSUE-FAIL $label (listed in doc/known_issues.rst)"; fi
    elif [ $status = PASS ]; then
      passed=$((passed + 1)); echo "PASS $label ($seconds s)"
    else
      failed=$((failed + 1)); failures+=("$label"); echo "FAIL $label, see $log"
      [ -f "$log" ] && grep -m 3 '^ERROR\|%Error\|%Fatal\|RESULT: FAIL' "$log" | sed 's/^/  /'
    fi
  done
done

if [ -s "$build/figures.txt" ]; then
  echo "figures (test, variant, seed, figure):"
  sed 's/^/  /' "$build/figures.txt"
fi
echo "tests in the known-issues list: $known_failed still failing (not counted below), $known_passed now passing"
[ ${#failures[@]} -gt 0 ] && printf 'failed: %s\n' "${failures[@]}"
echo "$((passed + known_passed)) passed, $failed failed"
[ $failed -eq 0 ]
