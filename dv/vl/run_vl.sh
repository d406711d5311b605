#!/usr/bin/env bash
# usage: dv/vl/run_vl.sh BUILD_DIR COVERAGE(0|1) THREADS TEST_NAME...
# builds the named top-level tests of dv/tests.list (or TEST_LIST) in Verilator and runs them;
# VL_TIMEOUT stops a run after that many seconds, VL_JOBS sets the compile jobs (4), and
# VL_TOP_FLIST builds every tb_top test from one file list, so that they share one model;
# VL_REPORT=0 leaves out the SNR report and the coverage merge
set -uo pipefail
build=$1 coverage=$2 threads=$3
shift 3
list=${TEST_LIST:-dv/tests.list}
known=dv/known_failures.list
mkdir -p "$build"
passed=0 failed=0 known_fail=0
failures=()
declare -A broken=()

if [[ $# -eq 0 ]]; then
  echo "no test named, give VT=\"name ...\""
  exit 1
fi

# one model per testbench, LANES and coverage setting
build_model() {
  local flist=$1 top=$2 lanes=$3 dir=$4
  local model_threads=1
  [[ $lanes -ge 256 ]] && model_threads=$threads
  local cov_flags=()
  [[ $coverage == 1 ]] && cov_flags=(--coverage-line --coverage-user)
  # At full width the inlined design and the DFG pass took more than 10 GB to verilate. Kept
  # apart, every lane instance shares its module's code.
  local wide_flags=()
  [[ $lanes -ge 256 ]] && wide_flags=(-fno-inline -fno-dfg --verilate-jobs 1)
  # Verilator joins its output into one file per compile job by default, and one such file of the
  # top did not compile in 2 GB, so the pieces are kept small.
  local groups=$((4 * ${VL_JOBS:-4}))
  [[ $lanes -ge 256 ]] && groups=64
  if [[ -x $dir/V$top && $dir/V$top -nt $flist ]] && ! find rtl dv/common dv/top dv/model dv/checkers dv/acq dv/vl/ldb_vl.vlt \
      -newer "$dir/V$top" -type f | grep -q .; then
    return 0
  fi
  mkdir -p "$dir"
  local start=$SECONDS rc
  /usr/bin/time -v verilator --binary --timing --assert -j "${VL_JOBS:-3}" --threads "$model_threads" \
    --top-module "$top" -GLANES="$lanes" --x-initial unique --timescale 1ns/1ps \
    -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN "${cov_flags[@]}" "${wide_flags[@]}" \
    --output-groups "$groups" dv/vl/ldb_vl.vlt \
    -CFLAGS "-I$PWD/dv/model -I$PWD/dv/top" -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    --Mdir "$dir" -o "V$top" \
    -f "$flist" >"$dir/build.log" 2>&1
  rc=$?
  echo "build of $dir: $((SECONDS - start)) s, peak $(awk '/Maximum resident/ {printf "%.1f", $NF / 1e6}' \
    "$dir/build.log") GB in one process"
  return $rc
}

for name in "$@"; do
  line=$(awk -v n="$name" '$1 == n' "$list")
  if [[ -z $line ]]; then
    echo "FAIL  $name: not in $list"
    failed=$((failed + 1))
    failures+=("$name")
    continue
  fi
  read -r _ flist top seed args <<<"$line"
  [[ -n ${VL_TOP_FLIST:-} && $top == tb_top ]] && flist=$VL_TOP_FLIST
  lanes=16
  plusargs=()
  for arg in $args; do
    case $arg in
      -GLANES=*) lanes=${arg#-GLANES=} ;;
      +*) plusargs+=("$arg") ;;
    esac
  done
  suffix=l$lanes
  [[ $coverage == 1 ]] && suffix=${suffix}_cov
  dir=$build/obj_${top}_$(basename "$flist" .f)_$suffix
  out=$build/$name
  mkdir -p "$out"
  start=$(date +%s)
  # a model that failed to build is not built again for the next test that shares it
  if [[ -n ${broken[$dir]:-} ]]; then
    echo "FAIL  $name: Verilator build of $dir failed before"
    failed=$((failed + 1))
    failures+=("$name")
    continue
  fi
  if ! build_model "$flist" "$top" "$lanes" "$dir"; then
    broken[$dir]=1
    echo "FAIL  $name: Verilator build failed, log $dir/build.log"
    sed '/Command being timed/,$d' "$dir/build.log" | tail -n 20 | sed 's/^/      /'
    failed=$((failed + 1))
    failures+=("$name")
    continue
  fi
  limit=()
  rm -f "$out/coverage.dat"
  [[ -n ${VL_TIMEOUT:-} ]] && limit=(timeout "$VL_TIMEOUT")
  # Verilator stops at the first $error, where the testbench counts them and reports at the end
  "${limit[@]}" "$dir/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
    +verilator+coverage+file+"$out/coverage.dat" "${plusargs[@]}" >"$out/sim.log" 2>&1
  rc=$?
  secs=$(($(date +%s) - start))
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
done

echo "known failures: $known_fail"
echo "verilator tests: $passed passed, $failed failed" | tee "$build/summary.txt"

[[ ${VL_REPORT:-1} == 0 ]] && exit $((failed > 0))

python3 dv/vl/top_report.py --logs "$build" "$@" | tee "$build/report.txt"
[[ ${PIPESTATUS[0]} -eq 0 ]] || failed=$((failed + 1))

if [[ $coverage == 1 ]]; then
  dv/vl/merge_cov.sh "$build" "$@" || failed=$((failed + 1))
fi
[[ $failed -eq 0 ]]
