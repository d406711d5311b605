#!/usr/bin/env bash
# usage: dv/vl/merge_cov.sh BUILD_DIR TEST_NAME...
# merges the coverage of the named tests' last runs and prints it per RTL file
set -uo pipefail
build=$1
shift

dats=()
for name in "$@"; do
  if [[ -f $build/$name/coverage.dat ]]; then
    dats+=("$build/$name/coverage.dat")
  else
    echo "no coverage data of $name in $build"
    exit 1
  fi
done
if [[ ${#dats[@]} -eq 0 ]]; then
  echo "no coverage data written"
  exit 1
fi

verilator_coverage --write "$build/coverage.dat" "${dats[@]}" || exit 1
verilator_coverage --write-info "$build/coverage.info" "$build/coverage.dat" || exit 1
echo "coverage of $# tests: $*"
python3 dv/vl/coverage_summary.py "$build/coverage.dat" rtl/ --groups "${VL_GROUPS:-30}" \
  --exclude dv/vl/coverage.exclude | tee "$build/coverage.txt"
exit "${PIPESTATUS[0]}"
