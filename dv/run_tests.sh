#!/usr/bin/env bash
# usage: dv/run_tests.sh SIM_HOOK BUILD_DIR [TEST_NAME]
# TEST_LIST names another list of the same format (default dv/tests.list)
# runs the lines of dv/tests.list, TEST_JOBS at a time (nproc by default) within a memory budget;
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

# a top-level run takes about 5.7 GB at LANES = 256 and 1.9 GB at 64, so the tests started together stay
# within TEST_MEM_GB (a weight of 6, 2 and 1 GB by width); a test above the budget runs alone
mem_budget=${TEST_MEM_GB:-10}
declare -A weight=() pid_weight=()
for name in "${order[@]}"; do
  case $(<"$build/$name/line") in
    *-GLANES=256*) weight[$name]=6 ;;
    *-GLANES=64*) weight[$name]=2 ;;
    *) weight[$name]=1 ;;
  esac
done
pending=("${order[@]}")
running=0 used=0
while ((${#pending[@]} > 0)); do
  pick=-1
  if ((running < jobs)); then
    for i in "${!pending[@]}"; do
      w=${weight[${pending[$i]}]}
      if ((used + w <= mem_budget || running == 0)); then
        pick=$i
        break
      fi
    done
  fi
  if ((pick < 0)); then
    wait -n -p done_pid
    running=$((running - 1))
    used=$((used - pid_weight[$done_pid]))
    unset "pid_weight[$done_pid]"
    continue
  fi
  name=${pending[$pick]}
  pending=("${pending[@]:0:pick}" "${pending[@]:pick+1}")
  run_one "$hook" "$build/$name" &
  running=$((running + 1))
  pid_weight[$!]=${weight[$name]}
  used=$((used + weight[$name]))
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
