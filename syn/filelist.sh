# Expand a file list into absolute paths: -f lines are relative to the
# repository root, -F lines and the files inside them to their own list.
# Callers define root and fail, and set files=() and incdirs=() before the call.
expand() {
  local list=$1 base=$2 line path
  [ -f "$list" ] || fail "file list $list not found"
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case $line in
      +incdir+*) path=${line#+incdir+}; [[ $path = /* ]] || path=$base/$path; incdirs+=("$path") ;;
      -F\ *) path=${line#-F }; [[ $path = /* ]] || path=$base/$path; expand "$path" "$(dirname "$path")" ;;
      -f\ *) path=${line#-f }; [[ $path = /* ]] || path=$root/$path; expand "$path" "$root" ;;
      *) [[ $line = /* ]] || line=$base/$line; files+=("$line") ;;
    esac
  done <"$list"
}
