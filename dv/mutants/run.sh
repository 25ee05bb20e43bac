#!/usr/bin/env bash
# Usage: run.sh [variant] [seed] [units]
set -u
variant=${1:-slc8}
seed=${2:-11}
units=$(echo "${3:-}" | tr ',' ' ')
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
cores=$(nproc)
jobs=${MUTANT_JOBS:-$(( cores / 2 > 0 ? cores / 2 : 1 ))}
test_jobs=${TEST_JOBS:-2}
limit=${MUTANT_TIMEOUT:-3600}

[ -f "$table" ] || { echo "no mutant table at $table"; exit 1; }
mkdir -p "$out"

# TABLE ACCESS
# Fields are read with awk and joined by a unit separator, because bash
# collapses empty fields when it splits on tabs.
field() {
  awk -F'\t' -v id="$1" -v column="$2" '
    /^#/ { next }
    $1 == "id" { for (i = 1; i <= NF; i++) index_of[$i] = i; next }
    $1 == id { print $(index_of[column]) }' "$table"
}

rows() {
  awk -F'\t' '
    /^#/ || NF == 0 { next }
    $1 == "id" { for (i = 1; i <= NF; i++) index_of[$i] = i; next }
    { print $(index_of["id"]) "\x1f" $(index_of["unit"]) "\x1f" $(index_of["test"]) }' "$table"
}

selected() {
  [ -z "$units" ] && return 0
  local unit
  for unit in $units; do [ "$unit" = "$1" ] && return 0; done
  return 1
}

test_names() {
  (cd "$root" && grep -h -v '^\s*\(#\|$\)' dv/*/tests.txt dv/*/*/tests.txt 2>/dev/null) |
    awk -v variant="$variant" '{ if (("," $2 ",") ~ ("," variant ",")) print $1 }'
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  rsync -a --exclude 'build/' "$root/rtl" "$root/dv" "$1/"
}

# ONE-LINE CHANGE
# The old text must be on the recorded line. A line that only moved is
# found again as the k-th of the n lines with exactly its text, as long as
# the file still holds n of them.
apply() {
  local file=$1 line=$2 result
  result=$(OLD="$3" NEW="$4" awk -v want="$line" -v occurrence="$5" '
    function trim(text) { sub(/^[ \t\r]+/, "", text); sub(/[ \t\r]+$/, "", text); return text }
    { text[NR] = $0; if (trim($0) == ENVIRON["OLD"]) { found[++count] = NR } }
    END {
      target = 0
      split(occurrence, place, "/")
      if (count == place[2] + 0) target = found[place[1] + 0]
      else if (want <= NR && trim(text[want]) == ENVIRON["OLD"]) target = want
      if (target == 0) { print "gone"; exit }
      match(text[target], /^[ \t]*/)
      text[target] = substr(text[target], 1, RLENGTH) ENVIRON["NEW"]
      for (i = 1; i <= NR; i++) print text[i] > (FILENAME ".mutant")
      print target
    }' "$file")
  [ "$result" = gone ] && { rm -f "$file.mutant"; echo gone; return 1; }
  mv "$file.mutant" "$file"
  echo "$result"
}

run_one() {
  local id=$1 test=$2 dest=$out/$1 location occurrence file line old new at rc verdict
  location=$(field "$id" location)
  old=$(field "$id" old)
  occurrence=$(field "$id" occurrence)
  new=$(field "$id" new)
  file=${location%:*}
  line=${location##*:}

  copy_tree "$dest"
  if ! at=$(apply "$dest/$file" "$line" "$old" "$new" "$occurrence"); then
    printf '%s\tline-gone\n' "$id" >"$dest/result"
    return
  fi
  if [ "$(diff "$root/$file" "$dest/$file" | grep -c '^>')" -ne 1 ]; then
    printf '%s\tline-gone\n' "$id" >"$dest/result"
    return
  fi

  # The copy starts from the benches built in the tree, so only the files
  # that the mutant changes are compiled again.
  (cd "$dest" && SLC_BUILD_FROM="$root/build" TEST_JOBS=$test_jobs \
    timeout "$limit" bash dv/run_tests.sh "$variant" "$seed" "$test") >"$dest/run.log" 2>&1
  rc=$?

  # A test kills only with a verdict of its own (check, assertion or cycle
  # watchdog). A wall-clock time-out or a crash is no kill.
  if grep -q '^  build failed' "$dest/run.log"; then
    verdict=build-error
  elif [ $rc -eq 124 ]; then
    verdict=no-verdict
  elif [ $rc -eq 0 ] && grep -q '^[0-9]* passed, 0 failed' "$dest/run.log"; then
    verdict=survived
  else
    local killers=() name
    for name in $(sed -n 's/^FAIL \([^ ,]*\),.*/\1/p' "$dest/run.log"); do
      grep -q 'RESULT: FAIL\|%Error\|%Fatal' "$dest/build/$variant/$name.log" 2>/dev/null && killers+=("$name")
    done
    if [ ${#killers[@]} -gt 0 ]; then
      verdict="killed by ${killers[*]}"
    else
      verdict=no-verdict
    fi
  fi
  [ "$at" != "$line" ] && verdict="$verdict, line moved to $at"
  printf '%s\t%s\n' "$id" "$verdict" >"$dest/result"
  find "$dest/build" -mindepth 2 -maxdepth 2 -type d -exec rm -rf {} +

  # A survivor whose row claims equivalence is proved at once, beside the
  # other mutants.
  case $verdict in survived*) ;; *) return ;; esac
  case $(field "$id" note) in equivalent:*) ;; *) return ;; esac
  EQY_JOBS=${EQY_JOBS:-$cores} EQY_TIMEOUT=$limit bash "$root/dv/mutants/eqy/prove.sh" "$id" >"$dest/proof.log" 2>&1
}

# SELECTION
mapfile -t all_tests < <(test_names)
declare -A baseline_of
runnable=()
results=$out/results.tsv
: >"$results"
while IFS=$'\x1f' read -r id unit test; do
  selected "$unit" || continue
  found=0
  for name in "${all_tests[@]}"; do [[ "$name" == $test ]] && found=1 && break; done
  if [ $found -eq 0 ]; then
    printf '%s\twaits\n' "$id" >>"$results"
    continue
  fi
  runnable+=("$id $test")
  baseline_of[$test]=pending
done < <(rows)

# BASELINE
# Every named test must pass on the unchanged design before a mutant counts.
# The baseline runs in the tree itself in one call, so it reuses the benches
# that make test built there. Its logs go to a folder of their own, because
# make test may run the same tests at the same time.
if [ ${#runnable[@]} -gt 0 ]; then
  patterns=$(printf '%s|' "${!baseline_of[@]}")
  (cd "$root" && SLC_LOGS="$out/baseline" timeout "$limit" bash dv/run_tests.sh "$variant" "$seed" "@(${patterns%|})") \
    >"$out/baseline.log" 2>&1
  declare -A passed_test
  # A listed known issue that passes counts as a pass here.
  for name in $(sed -n 's/^\(KNOWN-ISSUE-\)\{0,1\}PASS \([^ ]*\).*/\2/p' "$out/baseline.log"); do
    passed_test[$name]=1
  done
  for test in "${!baseline_of[@]}"; do
    baseline_of[$test]=fail
    for name in "${all_tests[@]}"; do
      [[ "$name" == $test ]] || continue
      if [ -n "${passed_test[$name]:-}" ]; then
        baseline_of[$test]=pass
      else
        baseline_of[$test]=fail
        break
      fi
    done
    [ "${baseline_of[$test]}" = pass ] || echo "baseline fails for $test, see $out/baseline.log"
  done
fi

# MUTANTS
for entry in "${runnable[@]}"; do
  id=${entry%% *}
  test=${entry#* }
  if [ "${baseline_of[$test]}" != pass ]; then
    printf '%s\tno-baseline\n' "$id" >>"$results"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "run $id against $test"
  run_one "$id" "$test" &
done
wait
for entry in "${runnable[@]}"; do
  id=${entry%% *}
  [ -f "$out/$id/result" ] && cat "$out/$id/result" >>"$results"
done

# PROOFS
# A survivor whose note claims equivalence counts only when its eqy job proves
# it in this run. A failed, undecided or timed-out proof leaves it a survivor.
claimed=()
while IFS=$'\t' read -r id verdict; do
  case $verdict in survived*) ;; *) continue ;; esac
  case $(field "$id" note) in equivalent:*) claimed+=("$id") ;; esac
done <"$results"
if [ ${#claimed[@]} -gt 0 ]; then
  echo "proofs of ${claimed[*]} with eqy"
  for id in "${claimed[@]}"; do
    cat "$out/$id/proof.log" 2>/dev/null || echo "$id: no proof ran"
  done >"$out/proofs.log"
  cat "$out/proofs.log"
  while IFS=$'\t' read -r id verdict; do
    if [[ " ${claimed[*]} " == *" $id "* ]]; then
      if grep -qx "$id: equivalent" "$out/proofs.log"; then
        verdict="$verdict, proved equivalent by eqy"
      else
        verdict="$verdict, eqy proof failed"
      fi
    fi
    printf '%s\t%s\n' "$id" "$verdict"
  done <"$results" >"$results.new"
  mv "$results.new" "$results"
fi

# RECORD
measured="make mutants VARIANT=$variant SEED=$seed${units:+ UNITS=\"$units\"}"
python3 "$root/dv/mutants/draw.py" --record "$results" --measured "$measured" || exit 1
sort "$results" | sed 's/\t/ /'

# A survivor counts against the run unless this run proved it equivalent or
# its row notes a waiver. At most two rows of the table may be waived.
killed=0 proved=0 waived=0 bad=0
while IFS=$'\t' read -r id verdict; do
  note=$(field "$id" note)
  case $verdict in
    killed*) killed=$((killed + 1)) ;;
    *"proved equivalent by eqy"*) proved=$((proved + 1)) ;;
    survived*) case $note in waived:*) waived=$((waived + 1)) ;; *) bad=$((bad + 1)) ;; esac ;;
    *) bad=$((bad + 1)) ;;
  esac
done <"$results"
total=$(wc -l <"$results")
rows_waived=$(awk -F'\t' '
  /^#/ || NF == 0 { next }
  $1 == "id" { for (i = 1; i <= NF; i++) index_of[$i] = i; next }
  $(index_of["note"]) ~ /^waived:/ { count++ }
  END { print count + 0 }' "$table")
echo "$total rows run: $killed killed, $proved proved equivalent, $waived waived, $bad neither"
echo "$((total - bad)) of $total mutants killed or accounted for"
[ "$total" -gt 0 ] || { echo "no mutant selected"; exit 1; }
[ "$rows_waived" -le 2 ] || { echo "$rows_waived rows waived, at most two may be"; exit 1; }
[ $bad -eq 0 ]
