#!/usr/bin/env bash
# Usage: dv/top/model_faults.sh [variant] [seed] [ids]
set -u
variant=${1:-slc8}
seed=${2:-11}
ids=${3:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/top/model_faults.tsv
out=$root/build/model_faults
build_from=${SLC_BUILD:-$root/build}
status=0
mkdir -p "$out"

while IFS=$'\t' read -r id file old new test message; do
  case $id in \#* | id | "") continue ;; esac
  [ -z "$ids" ] || [[ " $ids " == *" $id "* ]] || continue
  dest=$out/$id
  rm -rf "$dest"
  mkdir -p "$dest"
  rsync -a --exclude 'build/' "$root/rtl" "$root/dv" "$root/doc" "$dest/"

  # The old text must be on exactly one line of the file
  if [ "$(grep -cF -- "$old" "$root/$file")" != 1 ]; then
    echo "$id: the old text is not on exactly one line of $file"
    status=1
    continue
  fi
  OLD="$old" NEW="$new" perl -pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$dest/$file"
  if [ "$(diff "$root/$file" "$dest/$file" | grep -c '^>')" -ne 1 ]; then
    echo "$id: the fault did not change exactly one line"
    status=1
    continue
  fi

  # The copy starts from the benches built in the tree
  (cd "$dest" && SLC_BUILD_FROM="$build_from" SLC_BUILD="$dest/build" TEST_JOBS=${TEST_JOBS:-2} \
    bash dv/run_tests.sh "$variant" "$seed" "$test") >"$dest/run.log" 2>&1
  log=$dest/build/$variant/$test.log
  if grep -q '^  build failed' "$dest/run.log"; then
    echo "$id: build failed, see $dest/run.log"
    status=1
  elif grep -qF -- "$message" "$log" 2>/dev/null && grep -q 'RESULT: FAIL' "$log"; then
    echo "$id: caught by $test: $(grep -m1 -F -- "$message" "$log")"
  else
    echo "$id: not caught by $test, see $log"
    status=1
  fi
done <"$table"
exit $status
