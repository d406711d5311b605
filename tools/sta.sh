#!/usr/bin/env bash
# usage: tools/sta.sh ports TOP NETLIST SDC OUT_FILE [MACRO...] [-- LIB...]
#        tools/sta.sh time TOP NETLIST SDC OUT_DIR [MACRO...] [-- LIB...]
# ports writes one line per port bit: name, direction and worst setup slack in ps;
# time also reports the worst path through each pin pattern of STA_THROUGH
# NETLIST may name several files separated by blanks; LIB are extra Liberty files (unit models)
set -euo pipefail
mode=$1 top=$2 netlists=$3 sdc=$4 out=$5
shift 5
macros=() extra=()
while (($#)); do
  if [[ $1 == -- ]]; then
    shift
    extra=("$@")
    break
  fi
  macros+=("$1")
  shift
done

here=$(cd "$(dirname "$0")" && pwd)
# shellcheck source=tools/libs.sh
source "$here/libs.sh"
libs="$corner_libs
$(macro_libs "${macros[@]}")"
for lib in "${extra[@]}"; do
  libs="$libs
$lib"
done
for lib in $libs; do
  [ -f "$lib" ] || { echo "sta: missing library $lib" >&2; exit 2; }
done
for netlist in $netlists; do
  [ -s "$netlist" ] || { echo "sta: missing netlist $netlist" >&2; exit 2; }
done

case $mode in
  ports) work=$(dirname "$out") ;;
  time) work=$out ;;
  *) echo "sta: unknown mode $mode" >&2; exit 2 ;;
esac
mkdir -p "$work"
script=$work/sta_$mode.tcl
log=$work/sta_$mode.log

{
  for lib in $libs; do echo "read_liberty $lib"; done
  for netlist in $netlists; do echo "read_verilog $netlist"; done
  echo "if {![link_design -no_black_boxes $top]} { puts \"STA-LINK-FAILED\"; exit 1 }"
  echo "read_sdc $sdc"
  if [[ $mode == ports ]]; then
    echo "set channel [open $out w]"
    echo "foreach port [get_ports *] {"
    echo "  puts \$channel \"[get_full_name \$port] [get_property \$port direction] [get_property \$port slack_max]\""
    echo "}"
    echo "close \$channel"
  else
    echo "puts \"STA-WNS [worst_slack -max]\""
    echo "report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1 -no_line_splits > $out/paths.txt"
    echo "report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format end -digits 1 > $out/ends.txt"
    # named groups of pins, such as a return path between two units
    for pins in ${STA_THROUGH:-}; do
      echo "report_checks -path_delay max -through [get_pins {$pins}] -fields {fanout} -digits 1 -no_line_splits >> $out/through.txt"
    done
  fi
} > "$script"

if ! laypnr -exit "$script" > "$log" 2>&1; then
  tail -n 20 "$log" >&2
  echo "sta: $mode of $top failed" >&2
  exit 1
fi
if grep -q "STA-LINK-FAILED" "$log"; then
  grep -iE "not found|no cell|undefined" "$log" | head -n 10 >&2
  echo "sta: $top did not link; a module or cell is missing" >&2
  exit 1
fi

if [[ $mode == ports ]]; then
  [ -s "$out" ] || { echo "sta: no port slacks written for $top" >&2; exit 1; }
  exit 0
fi

wns=$(sed -n 's/^STA-WNS \(.*\)$/\1/p' "$log")
if ! [[ $wns =~ ^-?[0-9.]+(e[-+]?[0-9]+)?$ ]] || [ ! -s "$out/paths.txt" ]; then
  echo "sta: no slack or path report for $top; see $log" >&2
  exit 1
fi
printf 'wns_ps=%.0f\n' "$wns" > "$out/result.txt"
