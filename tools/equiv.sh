#!/usr/bin/env bash
# usage: tools/equiv.sh TOP LANES FILELIST SYN_DIR OUT_DIR [MACRO...]
# SYN_DIR holds netlist.v and st/ from synth.sh run with SYN_STAGES=SYN_DIR/st
set -euo pipefail
top=$1 lanes=$2 flist=$3 syn=$4 out=$5
shift 5

here=$(cd "$(dirname "$0")" && pwd)
# shellcheck source=tools/libs.sh
source "$here/libs.sh"

[ -s "$syn/netlist.v" ] && [ -f "$syn/st/hints.lec" ] || {
  echo "equiv: $syn has no netlist or no stages" >&2
  exit 2
}

# eqcheck refuses inputs in its working folder and paths through links, so they go one folder below
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$syn/netlist.v" "$out/in/netlist.v"
cp -r "$syn/st" "$out/in/st"

# macros are black boxes in both designs and compared at their pins
box_args=()
libs=()
for lib in $corner_libs; do libs+=("$lib"); done
for macro in "$@"; do
  box_args+=(--lib "$(macro_libs "$macro")" --blackbox "$macro")
  libs+=("$(macro_libs "$macro")")
done

# laid-out blocks inside a parent are boxes too, timed by their abstracts
boxes=(${EQ_BOXES:-})
box_libs=(${EQ_BOX_LIBS:-})
for i in "${!boxes[@]}"; do
  box_args+=(--lib "${box_libs[$i]}" --blackbox "${boxes[$i]}")
  libs+=("${box_libs[$i]}")
done

# EQ_PARAMETERS takes the place of LANES as in synth.sh, and none sets no parameter
parameters=${EQ_PARAMETERS:-LANES=$lanes}
[ "$parameters" = none ] && parameters=""
parameter_args=()
for parameter in $parameters; do parameter_args+=(-G "$parameter"); done

gatesyn ref --top "$top" "${box_args[@]}" "${parameter_args[@]}" -f "$flist" -o "$out/in/ref.v" \
  --findings "$out/findings.txt" >"$out/ref.log" 2>&1 || { tail -n 20 "$out/ref.log" >&2; exit 1; }

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for lib in "${libs[@]}"; do
    printf "%s'%s'" "$separator" "$lib"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/st']"
  echo "budget_wall_s: ${EQ_WALL_S:-1800}"
  echo "report_json: 'report.json'"
} >"$out/job.yaml"

# only exit 0 is a proof; 2 (no answer) fails like a difference
set +e
(cd "$out" && eqcheck --config job.yaml >eq.log 2>&1)
status=$?
set -e
grep -m1 'Verdict:' "$out/eq.log" || tail -n 5 "$out/eq.log"
if [ $status -ne 0 ]; then
  echo "equiv: $top LANES=$lanes not proved (eqcheck exit $status), see $out/eq.log" >&2
  exit 1
fi
echo "equiv: $top LANES=$lanes equivalent"
