#!/usr/bin/env bash
set -u
variant=${1:?variant}
seed=${2:-11}
filter=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/$variant
mkdir -p "$build"
jobs=$(nproc)

# Known failing tests: bullets of the form "- ``name``: reason" in the known-issues list
mapfile -t known < <(sed -n 's/^- ``\([A-Za-z0-9_.-]*\)``.*/\1/p' "$root/doc/known_issues.rst" 2>/dev/null)
is_known() { local name; for name in "${known[@]}"; do [ "$name" = "$1" ] && return 0; done; return 1; }

passed=0; failed=0; known_failed=0; known_passed=0
declare -A built
failures=()

while read -r spec; do
  tests_file=${spec%%:*}
  line=${spec#*:}
  read -r name variants top filelist plusargs <<<"$line"
  [[ ",$variants," == *",$variant,"* ]] || continue
  [ -n "$filter" ] && [[ "$name" != $filter ]] && continue
  dir=$(dirname "$tests_file")
  key="$top@$filelist"
  obj=$build/${top}_$(echo "$filelist" | md5sum | cut -c1-8)
  if [ -z "${built[$key]:-}" ]; then
    defines=""
    [ "$variant" = "slc2" ] && defines="+define+SLC_VARIANT_SLC2"
    echo "build $top ($filelist)"
    if verilator --binary --timing --assert --x-assign unique --x-initial unique \
         -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --build-jobs "$jobs" \
         -CFLAGS -O1 $defines -I"$root/rtl/include" -Mdir "$obj" -o sim \
         "$root/rtl/lint/verilator.vlt" -f "$root/$dir/$filelist" --top-module "$top" \
         >"$obj.build.log" 2>&1; then
      built[$key]=ok
    else
      built[$key]=fail
      echo "  build failed, see $obj.build.log"
      tail -20 "$obj.build.log"
    fi
  fi
  log=$build/$name.log
  status=FAIL
  if [ "${built[$key]}" = ok ]; then
    (cd "$root" && timeout 900 "$obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
       +seed="$seed" $plusargs) >"$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q '^RESULT: PASS' "$log" && ! grep -q '%Error\|RESULT: FAIL' "$log"; then
      status=PASS
    fi
  fi
  if is_known "$name"; then
    if [ $status = PASS ]; then known_passed=$((known_passed + 1)); echo "KNOWN-ISSUE-PASS $name"
    else known_failed=$((known_failed + 1)); echo "KNOWN-ISSUE-FAIL $name (listed in doc/known_issues.rst)"; fi
  elif [ $status = PASS ]; then
    passed=$((passed + 1)); echo "PASS $name"
  else
    failed=$((failed + 1)); failures+=("$name"); echo "FAIL $name, see $log"; tail -5 "$log" | sed 's/^/  /'
  fi
done < <(cd "$root" && grep -H -v '^\s*\(#\|$\)' dv/*/tests.txt dv/*/*/tests.txt 2>/dev/null)

total=$((passed + failed + known_failed + known_passed))
if [ $total -eq 0 ]; then
  echo "no test ran for $variant"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "tests in the known-issues list: $known_failed still failing (not counted below), $known_passed now passing"
[ ${#failures[@]} -gt 0 ] && echo "failed: ${failures[*]}"
echo "$((passed + known_passed)) passed, $failed failed"
[ $failed -eq 0 ]
