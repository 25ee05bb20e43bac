#!/usr/bin/env bash
# Usage: prove.sh [name pattern]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/formal
filter=${1:-*}
mkdir -p "$build"
command -v sby >/dev/null || { echo "prove: FAIL, sby not found"; exit 1; }

mapfile -t jobs < <(cd "$root/dv/formal" && ls $filter.sby 2>/dev/null)
[ ${#jobs[@]} -gt 0 ] || { echo "prove: FAIL, no proof matches $filter"; exit 1; }

# Every job must be a full proof: a bounded check is not accepted here. The
# jobs run side by side and report in order.
for job in "${jobs[@]}"; do
  name=${job%.sby}
  rm -f "$build/$name.rc"
  grep -q '^mode prove' "$root/dv/formal/$job" || continue
  (
    start=$SECONDS
    ( cd "$root/dv/formal" && timeout 1200 sby -f -d "$build/$name" "$job" ) >"$build/$name.log" 2>&1
    echo "$? $((SECONDS - start))" >"$build/$name.rc"
  ) &
done
wait

failed=0
for job in "${jobs[@]}"; do
  name=${job%.sby}
  if ! grep -q '^mode prove' "$root/dv/formal/$job"; then
    echo "FAIL $name (not a prove job)"; failed=$((failed + 1)); continue
  fi
  rc=1
  seconds=0
  [ -f "$build/$name.rc" ] && read -r rc seconds <"$build/$name.rc"
  if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS' "$build/$name.log"; then
    echo "PASS $name ($seconds s)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $rc), see $build/$name.log"
    grep -m 3 'summary\|ERROR\|FAIL' "$build/$name.log" | sed 's/^/  /'
  fi
done
echo "$(( ${#jobs[@]} - failed )) passed, $failed failed"
[ $failed -eq 0 ]
