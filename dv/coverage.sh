#!/usr/bin/env bash
# Usage: coverage.sh [variants] [name pattern]
# Set COVERAGE_REPORT_ONLY=1 to merge and report the data of an earlier run,
# COVERAGE_DIR to use another folder under build/, and COVERAGE_ALSO to merge
# the data of a run in a further folder under build/ into the table.
set -u
read -r -a variants <<<"${1:-slc8 slc2}"
filter=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=${COVERAGE_DIR:-build/coverage}
also=${COVERAGE_ALSO:-}
out=$root/$dir
mkdir -p "$out"

# RUNS
# The variants run one after another, each through the normal runner with
# coverage flags and this folder for its builds and logs.
status=0
if [ -z "${COVERAGE_REPORT_ONLY:-}" ]; then
  for variant in "${variants[@]}"; do
    rm -f "$out/$variant"/*.log.dat
    SLC_BUILD=$out SLC_COVERAGE="--coverage-line --coverage-user" \
      bash "$root/dv/run_tests.sh" "$variant" "${SEED:-11}" "$filter" | tee "$out/$variant.run.log"
    [ "${PIPESTATUS[0]}" -eq 0 ] || status=1
  done
fi

# MERGE
mapfile -t data < <(cd "$root" && ls "$dir"/*/*.log.dat ${also:+"$also"/*/*.log.dat} 2>/dev/null)
[ ${#data[@]} -gt 0 ] || { echo "no coverage data in $out"; exit 1; }
(cd "$root" && verilator_coverage -write "$dir/merged.dat" "${data[@]}") || exit 1
rm -rf "$out/annotated"
(cd "$root" && verilator_coverage --annotate "$dir/annotated" --annotate-min 1 \
  "$dir/merged.dat" >/dev/null) || exit 1

# TABLE
# Instances of a module are merged: a line is hit when any point that spans
# it counted in any instance, and a branch when it counted in any instance.
tr '\001\002' '|=' <"$out/merged.dat" | awk -F"'" '
  /^C / {
    delete key
    n = split($2, fields, "|")
    for (i = 1; i <= n; i++) {
      eq = index(fields[i], "=")
      if (eq) key[substr(fields[i], 1, eq - 1)] = substr(fields[i], eq + 1)
    }
    file = key["f"]
    if (file !~ /^rtl\//) next
    count = $3 + 0
    if (key["t"] == "user") {
      point = file SUBSEP key["l"] SUBSEP key["n"]
      user[point] = user[point] || count > 0
      next
    }
    if (key["t"] == "branch") {
      point = file SUBSEP key["l"] SUBSEP key["n"] SUBSEP key["o"]
      branch[point] = branch[point] || count > 0
      branch_file[point] = file
    }
    span = ("S" in key) ? key["S"] : key["l"]
    parts = split(span, ranges, ",")
    for (p = 1; p <= parts; p++) {
      if (split(ranges[p], ends, "-") == 1) ends[2] = ends[1]
      for (l = ends[1] + 0; l <= ends[2] + 0; l++) {
        line[file SUBSEP l] = line[file SUBSEP l] || count > 0
        line_file[file SUBSEP l] = file
      }
    }
    files[file] = 1
  }
  function percent(hit, total) { return total ? sprintf("%5.1f", 100 * hit / total) : "    -" }
  END {
    for (point in line) { lines[line_file[point]]++; lines_hit[line_file[point]] += line[point] }
    for (point in branch) { branches[branch_file[point]]++; branches_hit[branch_file[point]] += branch[point] }
    printf "%-36s %15s %7s %15s %7s\n", "file", "lines", "%", "branches", "%"
    count = 0
    for (file in files) sorted[++count] = file
    for (i = 2; i <= count; i++)
      for (j = i; j > 1 && sorted[j - 1] > sorted[j]; j--) { t = sorted[j]; sorted[j] = sorted[j - 1]; sorted[j - 1] = t }
    for (i = 1; i <= count; i++) {
      file = sorted[i]
      printf "%-36s %7d / %5d %7s %7d / %5d %7s\n", file, lines_hit[file], lines[file], \
        percent(lines_hit[file], lines[file]), branches_hit[file], branches[file], \
        percent(branches_hit[file], branches[file])
      total_lines += lines[file]; total_lines_hit += lines_hit[file]
      total_branches += branches[file]; total_branches_hit += branches_hit[file]
    }
    printf "%-36s %7d / %5d %7s %7d / %5d %7s\n", "total rtl/", total_lines_hit, total_lines, \
      percent(total_lines_hit, total_lines), total_branches_hit, total_branches, \
      percent(total_branches_hit, total_branches)
    for (point in user) { users++; users_hit += user[point] }
    printf "cover properties: %d of %d hit\n", users_hit, users
  }' | tee "$out/table.txt"
echo "merged data in $dir/merged.dat, annotated sources in $dir/annotated"
exit $status
