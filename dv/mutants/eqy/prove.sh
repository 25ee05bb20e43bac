#!/usr/bin/env bash
# Usage: prove.sh <id>...
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants/eqy
status=0

field() {
  awk -F'\t' -v id="$1" -v column="$2" '
    /^#/ { next }
    $1 == "id" { for (i = 1; i <= NF; i++) index_of[$i] = i; next }
    $1 == id { print $(index_of[column]) }' "$table"
}

# GATE COPY
# The mutant is placed exactly as run.sh places it, as the k-th of the n
# lines with the old text, or on the recorded line.
mutate() {
  local file=$1 line=$2 occurrence=$3
  OLD="$4" NEW="$5" awk -v want="$line" -v occurrence="$occurrence" '
    function trim(text) { sub(/^[ \t\r]+/, "", text); sub(/[ \t\r]+$/, "", text); return text }
    { text[NR] = $0; if (trim($0) == ENVIRON["OLD"]) { found[++count] = NR } }
    END {
      target = 0
      split(occurrence, place, "/")
      if (count == place[2] + 0) target = found[place[1] + 0]
      else if (want <= NR && trim(text[want]) == ENVIRON["OLD"]) target = want
      if (target == 0) exit 1
      match(text[target], /^[ \t]*/)
      text[target] = substr(text[target], 1, RLENGTH) ENVIRON["NEW"]
      for (i = 1; i <= NR; i++) print text[i] > (FILENAME ".mutant")
    }' "$file" && mv "$file.mutant" "$file"
}

for id in "$@"; do
  config=$root/dv/mutants/eqy/$id.eqy
  [ -f "$config" ] || { echo "$id: no proof script"; status=1; continue; }
  location=$(field "$id" location)
  dest=$out/$id
  rm -rf "$dest"
  mkdir -p "$dest/gold" "$dest/gate"
  cp -r "$root/rtl" "$dest/gold/"
  cp -r "$root/rtl" "$dest/gate/"
  cp "$root"/dv/mutants/eqy/*.sv "$dest/"
  if ! mutate "$dest/gate/${location%:*}" "${location##*:}" "$(field "$id" occurrence)" \
       "$(field "$id" old)" "$(field "$id" new)"; then
    echo "$id: line gone"; status=1; continue
  fi
  if [ "$(diff -r "$dest/gold" "$dest/gate" | grep -c '^>')" -ne 1 ]; then
    echo "$id: mutant not applied"; status=1; continue
  fi

  # A proof still running at the time limit is undecided, which is no proof.
  (cd "$dest" && timeout "${EQY_TIMEOUT:-3600}" eqy -j "${EQY_JOBS:-4}" -f "$config" -d work) >"$dest/eqy.log" 2>&1
  if [ $? -eq 0 ] && [ -f "$dest/work/PASS" ]; then
    echo "$id: equivalent"
  else
    echo "$id: not proved, see $dest/eqy.log"
    status=1
  fi
done
exit $status
