#!/usr/bin/env bash
# Usage: run_tests.sh variant [seeds] [name pattern]
set -u
variant=${1:?variant}
read -r -a seeds <<<"${2:-11}"
filter=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
# A coverage run (dv/coverage.sh) passes its own build folder and Verilator
# flags, and the mutant baseline its own log folder.
build_root=${SLC_BUILD:-$root/build}
build=$build_root/$variant
logs=${SLC_LOGS:-$build}
common=$build_root/common
coverage_flags=${SLC_COVERAGE:-}
jobs=${TEST_JOBS:-$(nproc)}
build_slots=${BUILD_SLOTS:-$(( (jobs + 3) / 4 ))}
mkdir -p "$build" "$common" "$logs"
[ ${#seeds[@]} -gt 0 ] || { echo "no seed given"; echo "0 passed, 1 failed"; exit 1; }

# Known failing tests: bullets of the form "- ``name``: reason" in the known-issues list, or
# "- ``name`` (variant): reason" for a test that fails in one variant only
mapfile -t known < <(sed -n 's/^- ``\([A-Za-z0-9_.-]*\)``\( (\([a-z0-9]*\))\)\{0,1\}:.*/\1 \3/p' \
  "$root/doc/known_issues.rst" 2>/dev/null)
is_known() {
  local entry name only
  for entry in "${known[@]}"; do
    read -r name only <<<"$entry"
    [ "$name" = "$1" ] && { [ -z "$only" ] || [ "$only" = "$variant" ]; } && return 0
  done
  return 1
}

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

# Verilator rewrites every file it generates, so make would compile a whole
# bench again after any change. When Verilator ran and no header or makefile
# changed, an object whose generated sources (from its dependency file) all
# came out identical is marked current, after the precompiled headers.
compile_bench() {
  local bench=$1 obj=$2 defines=$3 sums=$2.sums current
  if [ ! -d "$obj" ] && [ -n "${SLC_BUILD_FROM:-}" ] && [ -d "$SLC_BUILD_FROM/${obj#"$build_root"/}" ]; then
    cp -a "$SLC_BUILD_FROM/${obj#"$build_root"/}" "$obj"
  fi
  (cd "$obj" 2>/dev/null && md5sum *.cpp *.h *.mk) >"$sums.old" 2>/dev/null
  verilator --main --exe --timing --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --output-groups 0 \
    -CFLAGS -O1 $defines $coverage_flags -I"$root/rtl/include" -Mdir "$obj" -o sim \
    "$root/rtl/lint/verilator.vlt" -f "$root/${dir_of[$bench]}/${file_of[$bench]}" --top-module "${top_of[$bench]}" || return 1
  (cd "$obj" && md5sum *.cpp *.h *.mk) >"$sums"
  if [ "$obj/V${top_of[$bench]}.mk" -nt "$sums.old" ] && cmp -s <(grep -v '\.cpp$' "$sums.old") <(grep -v '\.cpp$' "$sums"); then
    mapfile -t current < <(cd "$obj" && grep -Fxf "$sums.old" "$sums" | awk '
      FILENAME == "-" { same[$2] = 1; next }
      FNR == 1 { target = "" }
      {
        for (i = 1; i <= NF; i++) {
          if ($i == "\\") continue
          if (target == "") { target = substr($i, 1, length($i) - 1); fresh[target] = 1; continue }
          if ($i !~ /^\// && !same[$i]) fresh[target] = 0
        }
      }
      END { for (target in fresh) if (fresh[target]) print target }' - *.d 2>/dev/null)
    [ ${#current[@]} -gt 0 ] && (cd "$obj" && touch -c *.gch && touch -c "${current[@]}")
  fi
  make -C "$obj" -f "V${top_of[$bench]}.mk" -j "$jobs" sim
}

# Benches build side by side, a few at a time.
declare -A obj_of built
unique=()
status_dir=$(mktemp -d)
for bench in "${benches[@]}"; do
  [ -n "${obj_of[$bench]:-}" ] && continue
  unique+=("$bench")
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
  while [ "$(jobs -rp | wc -l)" -ge "$build_slots" ]; do wait -n; done
  (
    # A bench that both variants or the mutant baseline share is built by
    # one run at a time.
    exec 9>"$obj.lock"
    flock 9
    start=$SECONDS
    if compile_bench "$bench" "$obj" "$defines" >"$obj.build.log" 2>&1; then
      echo "ok $((SECONDS - start))" >"$status_dir/${obj##*/}"
    else
      echo "fail $((SECONDS - start))" >"$status_dir/${obj##*/}"
    fi
  ) &
done
wait
for bench in "${unique[@]}"; do
  obj=${obj_of[$bench]}
  status=fail
  seconds=0
  [ -f "$status_dir/${obj##*/}" ] && read -r status seconds <"$status_dir/${obj##*/}"
  built[$bench]=$status
  echo "build ${top_of[$bench]} (${file_of[$bench]})"
  if [ "$status" = ok ]; then
    echo "  built in $seconds s"
  else
    echo "  build failed, see $obj.build.log"
    tail -20 "$obj.build.log"
  fi
done
rm -rf "$status_dir"

# RUNS
# Tests run in parallel, up to one per core. Names that share a bench and
# plusargs share one run.
log_of() {
  if [ ${#seeds[@]} -eq 1 ]; then echo "$logs/$1.log"; else echo "$logs/seeds/$1.$2.log"; fi
}
[ ${#seeds[@]} -gt 1 ] && mkdir -p "$logs/seeds"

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
: >"$logs/figures.txt"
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
      sed -n "s/^FIGURE /$name $variant seed $seed /p" "$log" >>"$logs/figures.txt"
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

if [ -s "$logs/figures.txt" ]; then
  echo "figures (test, variant, seed, figure):"
  sed 's/^/  /' "$logs/figures.txt"
fi
echo "tests in the known-issues list: $known_failed still failing (not counted below), $known_passed now passing"
[ ${#failures[@]} -gt 0 ] && printf 'failed: %s\n' "${failures[@]}"
echo "$((passed + known_passed)) passed, $failed failed"
[ $failed -eq 0 ]
