#!/usr/bin/env bash
# usage: dv/run_tests.sh SIM_HOOK BUILD_DIR [TEST_NAME]
# TEST_LIST names another list of the same format (default dv/tests.list)
# runs the lines of dv/tests.list, TEST_JOBS at a time (nproc by default);
# tests named in dv/known_failures.list are reported, not counted as failures
set -uo pipefail
hook=$1 build=$2 only=${3:-}
list=${TEST_LIST:-dv/tests.list}
known=dv/known_failures.list
jobs=${TEST_JOBS:-$(nproc)}

names=()
while read -r name flist top seed args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$only" && "$name" != "$only" ]] && continue
  names+=("$name")
  out="$build/$name"
  mkdir -p "$out"
  rm -f "$out/rc" "$out/secs"
  printf '%s\n' "$flist" "$top" "$seed" "$args" > "$out/line"
done <"$list"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "no test matched '${only}'"
  exit 1
fi

run_one() {
  local hook=$1 out=$2 flist top seed args start rc
  { read -r flist; read -r top; read -r seed; read -r args; } <"$out/line"
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$hook" "$flist" "$top" "$seed" "$out" $args >"$out/sim.log" 2>&1
  rc=$?
  echo $(($(date +%s) - start)) >"$out/secs"
  echo "$rc" >"$out/rc"
}

# the longest tests of the last run start first
order=()
while read -r _ name; do
  order+=("$name")
done < <(for name in "${names[@]}"; do
  secs=0
  [[ -f "$build/$name/last_secs" ]] && secs=$(<"$build/$name/last_secs")
  echo "$secs $name"
done | sort -rn -k1,1 -s)

running=0
for name in "${order[@]}"; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  run_one "$hook" "$build/$name" &
  running=$((running + 1))
done
wait

passed=0 failed=0 known_fail=0
for name in "${names[@]}"; do
  out="$build/$name"
  rc=$(cat "$out/rc" 2>/dev/null || echo none)
  secs=$(cat "$out/secs" 2>/dev/null || echo 0)
  cp "$out/secs" "$out/last_secs" 2>/dev/null
  if [[ $rc == 0 ]] && grep -qE "^PASS $name checks=[1-9][0-9]*" "$out/sim.log"; then
    passed=$((passed + 1))
    echo "pass  $name (${secs}s) $(grep -oE 'checks=[0-9]+' "$out/sim.log" | tail -n 1)"
  elif [[ -f $known ]] && grep -qE "^$name[[:space:]]" "$known"; then
    known_fail=$((known_fail + 1))
    echo "known $name (${secs}s) rc=$rc, listed in $known"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (${secs}s) rc=$rc, log $out/sim.log"
    tail -n 15 "$out/sim.log" | sed 's/^/      /'
  fi
done

echo "known failures: $known_fail"
echo "tests: $passed passed, $failed failed" | tee "$build/summary.txt"
[[ $failed -eq 0 ]]
