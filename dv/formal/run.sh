#!/usr/bin/env bash
# usage: dv/formal/run.sh BUILD_DIR [proof...]
#        dv/formal/run.sh --mutants BUILD_DIR [mutant...]
set -uo pipefail
cd "$(dirname "$0")/../.."

mutants=0
if [ "${1:-}" = "--mutants" ]; then
  mutants=1
  shift
fi
build=$(realpath -m "${1:?build folder}")
shift

jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-600}

for tool in sby yosys yosys-abc bitwuzla perl python3; do
  command -v "$tool" >/dev/null || { echo "formal: missing tool $tool"; exit 1; }
done

# one work folder per run, with the rtl, the harnesses and the port-only stubs a proof names
prepare() {
  local work=$1 rtl=$2 proof=$3
  rm -rf "$work"
  mkdir -p "$work/stubs"
  ln -s "$rtl" "$work/rtl"
  ln -s "$PWD/dv/formal" "$work/formal"
  local stubs
  stubs=$(sed -n 's/^# stubs: *//p' "dv/formal/$proof.sby")
  if [ -n "$stubs" ]; then
    # shellcheck disable=SC2086
    python3 .ci/lint_stubs.py "$work/stubs" $stubs || return 1
  fi
  cp "dv/formal/$proof.sby" "$work/"
}

# engine and depth as the report gives them
bound() {
  local file=dv/formal/$1.sby depth engines
  engines=$(awk '/^\[engines\]/{on = 1; next} /^\[/{on = 0} on && NF' "$file" | paste -sd, | sed 's/,/, /g')
  depth=$(sed -n 's/^depth *//p' "$file")
  if grep -q '^mode prove' "$file"; then
    echo "unbounded, $engines${depth:+, induction depth $depth}"
  else
    echo "bounded to depth ${depth:-20}, $engines"
  fi
}

# prints PASS, FAIL, UNKNOWN, TIMEOUT or ERROR
run_one() {
  local work=$1 proof=$2 status
  (cd "$work" && timeout "$limit" sby -f -d run "$proof.sby" > sby.log 2>&1)
  case $? in
    0) status=PASS ;;
    124) status=TIMEOUT ;;
    *) status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/sby.log" | tail -n 1) ;;
  esac
  # an induction step that fails without a trace from reset leaves the proof undecided
  if [ "$status" = ERROR ] && grep -q "Temporal induction failed" "$work/sby.log"; then
    status=UNKNOWN
  fi
  echo "${status:-ERROR}"
}
export -f prepare bound run_one
export limit

if [ $mutants = 0 ]; then
  proofs=("$@")
  [ ${#proofs[@]} -gt 0 ] || mapfile -t proofs < <(ls dv/formal/*.sby | xargs -n 1 basename | sed 's/\.sby$//')
  mkdir -p "$build/formal"
  printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c '
    work='"$build"'/formal/{}
    if ! prepare "$work" "$PWD/rtl" {} >/dev/null 2>&1; then echo ERROR > '"$build"'/formal/{}.status; exit 0; fi
    run_one "$work" {} > '"$build"'/formal/{}.status'
  # a failing proof named formal_NAME in the known failures is reported, not counted
  failed=0 known=0
  for proof in "${proofs[@]}"; do
    status=$(cat "$build/formal/$proof.status" 2>/dev/null || echo ERROR)
    if [ "$status" = FAIL ] && grep -qE "^formal_$proof[[:space:]]" dv/known_failures.list; then
      echo "formal $proof: known FAIL ($(bound "$proof")), listed in dv/known_failures.list"
      known=$((known + 1))
      continue
    fi
    echo "formal $proof: $status ($(bound "$proof"))"
    [ "$status" = PASS ] || failed=$((failed + 1))
  done
  summary="formal: $((${#proofs[@]} - failed - known)) of ${#proofs[@]} proofs pass, $known known failures"
  echo "$summary" | tee "$build/formal/summary.txt"
  [ $failed = 0 ]
  exit
fi

# mutants: each line of dv/formal/mutants.list is a name, a proof, an rtl file and a perl substitution
list=dv/formal/mutants.list
mapfile -t names < <(awk '!/^#/ && NF {print $1}' "$list")
[ $# -gt 0 ] && names=("$@")
mkdir -p "$build/formal_mutants"
mutate() {
  local name=$1 build=$2 list=$3 proof file edit out
  read -r proof file < <(awk -v n="$name" '$1 == n {print $2, $3}' "$list")
  edit=$(awk -v n="$name" '$1 == n {sub(/^[^ ]+ +[^ ]+ +[^ ]+ +/, ""); print}' "$list")
  out=$build/formal_mutants/$name
  rm -rf "$out" && mkdir -p "$out"
  cp -r rtl "$out/rtl"
  perl -pi -e "$edit" "$out/rtl/$file"
  if cmp -s "rtl/$file" "$out/rtl/$file"; then echo "$proof UNCHANGED" > "$out.status"; return; fi
  if ! prepare "$out/work" "$out/rtl" "$proof" >/dev/null 2>&1; then echo "$proof ERROR" > "$out.status"; return; fi
  echo "$proof $(run_one "$out/work" "$proof")" > "$out.status"
}
export -f mutate
printf '%s\n' "${names[@]}" | xargs -P "$jobs" -I{} bash -c 'mutate "$@"' _ {} "$build" "$list"
survived=0
for name in "${names[@]}"; do
  read -r proof status < "$build/formal_mutants/$name.status"
  if [ "$status" = FAIL ]; then
    echo "formal mutant $name: caught by $proof"
  elif [ "$status" = UNKNOWN ]; then
    echo "formal mutant $name: $proof no longer closes, but gives no trace from reset"
    survived=$((survived + 1))
  else
    echo "formal mutant $name: not caught by $proof ($status)"
    survived=$((survived + 1))
  fi
done
echo "formal mutants: $((${#names[@]} - survived)) of ${#names[@]} caught" | tee "$build/formal_mutants/summary.txt"
[ $survived = 0 ]
