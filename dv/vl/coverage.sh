#!/usr/bin/env bash
# usage: dv/vl/coverage.sh BUILD_DIR
# runs the tests of dv/vl/coverage.list in Verilator with line, branch and covergroup coverage,
# merges them and checks the totals and bins against dv/vl/coverage.exclude;
# VL_BUILDS models are built and VL_RUNS tests run at a time, COVERAGE_LIST names another list
set -uo pipefail
build=$1
list=${COVERAGE_LIST:-dv/vl/coverage.list}
builds=${VL_BUILDS:-3}
runs=${VL_RUNS:-4}
mkdir -p "$build"
export VL_TOP_FLIST=dv/acq/acq.f VL_REPORT=0

names=()
while read -r name _; do
  [[ -z $name || $name == \#* ]] && continue
  names+=("$name")
done <"$list"
if [[ ${#names[@]} -eq 0 ]]; then
  echo "coverage: no test in $list"
  exit 1
fi

# the first test of each testbench builds its model, the others only run
declare -A seen
first=() rest=()
for name in "${names[@]}"; do
  line=$(awk -v n="$name" '$1 == n' dv/tests.list)
  if [[ -z $line ]]; then
    echo "coverage: $name is not in dv/tests.list"
    exit 1
  fi
  read -r _ flist top _ args <<<"$line"
  [[ $top == tb_top ]] && flist=$VL_TOP_FLIST
  lanes=$(grep -oE -- '-GLANES=[0-9]+' <<<"$args" || echo 16)
  key="$flist $top $lanes"
  if [[ -z ${seen[$key]:-} ]]; then
    seen[$key]=1
    first+=("$name")
  else
    rest+=("$name")
  fi
done

start=$SECONDS
rm -f "$build"/*/coverage.dat
run() { prlimit --as="$VL_MEM" dv/vl/run_vl.sh "$build" 1 1 "$1" >"$build/$1.out" 2>&1; }
export -f run
export build VL_MEM=${VL_MEM:-6000000000}
printf '%s\n' "${first[@]}" | xargs -P "$builds" -I{} bash -c 'run {}'
echo "coverage: ${#first[@]} models built and run in $((SECONDS - start)) s"
grep -h "^build of" "$build"/*.out 2>/dev/null
if ((${#rest[@]})); then
  printf '%s\n' "${rest[@]}" | xargs -P "$runs" -I{} bash -c 'run {}'
fi
echo "coverage: ${#names[@]} tests in $((SECONDS - start)) s"

failed=0
for name in "${names[@]}"; do
  result=$(grep -E "^(pass|known|FAIL) +$name[ :]" "$build/$name.out" | tail -n 1)
  echo "${result:-FAIL  $name: no result}"
  [[ $result == pass* || $result == known* ]] || failed=1
done

# a failed test still gives its coverage, and the target fails at the end
dats=()
for name in "${names[@]}"; do
  if [[ -s $build/$name/coverage.dat ]]; then
    dats+=("$build/$name/coverage.dat")
  else
    echo "coverage: no coverage data of $name"
    failed=1
  fi
done
rm -f "$build/coverage.dat" "$build/coverage.txt"
if ((${#dats[@]})); then
  verilator_coverage --write "$build/coverage.dat" "${dats[@]}" || exit 1
  python3 dv/vl/coverage_summary.py "$build/coverage.dat" rtl/ --groups 40 \
    --exclude dv/vl/coverage.exclude --minimum 90 | tee "$build/coverage.txt"
  [[ ${PIPESTATUS[0]} -eq 0 ]] || failed=1
fi
exit "$failed"
