#!/usr/bin/env bash
# usage: dv/mutants/run.sh SIM_HOOK BUILD_DIR SCOPE [ID...]
# SCOPE is ci (rows marked ci) or all; runs each mutant on a copy of the tree
# a row may name several tests, separated by commas, and is killed by the first that fails
set -uo pipefail
hook=$1 build=$2 scope=$3
shift 3
only=("$@")
here=dv/mutants
table=$here/table
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
limit=${MUTANT_TIMEOUT:-900}
root=$(pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

# rows proved equivalent or waived, each with its reason
listed() { grep -qE "^$2[[:space:]]" "$here/$1" 2>/dev/null; }

run_row() {
  local id=$1 file=$2 test=$3 old=$4 new=$5 copy=$build/$1 line flist top seed args status name rc start
  rm -rf "$copy"
  mkdir -p "$copy/build"
  cp -r rtl dv tools "$copy/"
  ln -s "$root/build/cases" "$copy/build/cases"

  # the line is taken from the file it was drawn in, or else found by its text anywhere in rtl/
  if ! OLD=$old NEW=$new python3 - "$copy/rtl" "$copy/$file" <<'PY'; then
import os, pathlib, sys
old, new = os.environ["OLD"], os.environ["NEW"]
def find(paths):
    hits = []
    for path in paths:
        lines = path.read_text().split("\n")
        hits += [(path, lines, i) for i, line in enumerate(lines) if line.strip() == old]
    return hits
drawn = pathlib.Path(sys.argv[2])
hits = find([drawn]) if drawn.exists() else []
if len(hits) != 1:
    hits = find(sorted(pathlib.Path(sys.argv[1]).rglob("*.v")))
if len(hits) != 1:
    sys.exit(3)
path, lines, index = hits[0]
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
path.write_text("\n".join(lines))
PY
    echo "gone" > "$copy/status"
    return
  fi

  # the tests of a row run in order until one of them fails
  start=$(date +%s)
  status=survived
  for name in ${test//,/ }; do
    line=$(awk -v t="$name" '$1 == t' dv/tests.list)
    if [[ -z $line ]]; then
      status=notest
      break
    fi
    read -r _ flist top seed args <<< "$line"
    # shellcheck disable=SC2086
    (cd "$copy" && timeout "$limit" "$root/$hook" "$flist" "$top" "$seed" "$copy/sim_$name" $args > "$copy/sim_$name.log" 2>&1)
    rc=$?
    if [[ $rc -eq 124 ]]; then
      status=timeout
    elif [[ $rc -eq 3 ]]; then
      status=nobuild
    elif [[ $rc -ge 128 ]]; then
      status=crashed
    elif [[ $rc -eq 0 ]] && grep -qE "^PASS $name checks=[1-9]" "$copy/sim_$name.log"; then
      continue
    else
      status=killed
      echo "$name" > "$copy/killer"
    fi
    break
  done
  echo "$status" > "$copy/status"
  echo $(($(date +%s) - start)) > "$copy/secs"
}

rows=()
while IFS=$'\t' read -r id runs kind file test operator old new; do
  [[ -z $id || $id == \#* ]] && continue
  [[ $scope == ci && $runs != ci ]] && continue
  if ((${#only[@]})) && [[ ! " ${only[*]} " == *" $id "* ]]; then continue; fi
  rows+=("$id")
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$test" "$old" "$new" > "$build/$id.row"
done < "$table"

running=0
for id in "${rows[@]}"; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  IFS=$'\t' read -r _ file test old new < "$build/$id.row"
  run_row "$id" "$file" "$test" "$old" "$new" &
  running=$((running + 1))
done
wait

killed=0 equivalent=0 waived=0 survived=0 other=0
bad=()
for id in "${rows[@]}"; do
  status=$(cat "$build/$id/status" 2>/dev/null || echo "crashed")
  IFS=$'\t' read -r _ file test _ _ < "$build/$id.row"
  case $status in
    killed) killed=$((killed + 1)) ;;
    *)
      if listed equivalent "$id"; then
        status="$status, proved equivalent"
        equivalent=$((equivalent + 1))
      elif listed waivers "$id"; then
        status="$status, waived"
        waived=$((waived + 1))
      elif [[ $status == survived ]]; then
        survived=$((survived + 1))
        bad+=("$id")
      else
        other=$((other + 1))
        bad+=("$id")
      fi
      ;;
  esac
  secs=$(cat "$build/$id/secs" 2>/dev/null || echo 0)
  killer=$(cat "$build/$id/killer" 2>/dev/null || true)
  echo "$id $status${killer:+ by $killer} ($test on $file, ${secs}s)"
done
echo "mutants: $killed killed, $survived survived, $equivalent equivalent, $waived waived, $other not run to an end" \
  | tee "$build/summary.txt"

waiver_rows=$(cat "$here/waivers" 2>/dev/null | grep -cE '^m[0-9]')
if ((waiver_rows > 2)); then
  echo "mutants: more than two waived rows in $here/waivers"
  exit 1
fi
((${#bad[@]} == 0))
