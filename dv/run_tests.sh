#!/usr/bin/env bash
# usage: dv/run_tests.sh SIM_HOOK BUILD_DIR [TEST_NAME]
# TEST_LIST names another list of the same format (default dv/tests.list)
# runs the lines of dv/tests.list; tests named in dv/known_failures.list are reported, not counted as failures
set -uo pipefail
hook=$1 build=$2 only=${3:-}
list=${TEST_LIST:-dv/tests.list}
known=dv/known_failures.list
passed=0 failed=0 known_fail=0 ran=0
failures=()

while read -r name flist top seed args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$only" && "$name" != "$only" ]] && continue
  ran=$((ran + 1))
  out="$build/$name"
  mkdir -p "$out"
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$hook" "$flist" "$top" "$seed" "$out" $args >"$out/sim.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  if [[ $rc -eq 0 ]] && grep -qE "^PASS $name checks=[1-9][0-9]*" "$out/sim.log"; then
    passed=$((passed + 1))
    echo "pass  $name (${secs}s) $(grep -oE 'checks=[0-9]+' "$out/sim.log" | tail -n 1)"
  elif [[ -f $known ]] && grep -qE "^$name[[:space:]]" "$known"; then
    known_fail=$((known_fail + 1))
    echo "known $name (${secs}s) rc=$rc, listed in $known"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL  $name (${secs}s) rc=$rc, log $out/sim.log"
    tail -n 15 "$out/sim.log" | sed 's/^/      /'
  fi
done <"$list"

if [[ $ran -eq 0 ]]; then
  echo "no test matched '${only}'"
  exit 1
fi
echo "known failures: $known_fail"
echo "tests: $passed passed, $failed failed" | tee "$build/summary.txt"
[[ $failed -eq 0 ]]
