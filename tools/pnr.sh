#!/usr/bin/env bash
# usage: tools/pnr.sh BLOCK NETLIST SDC CONFIG WORK_DIR [MACRO...]
# runs the stock flow from a synthesized netlist to the routed netlist and the final reports
set -euo pipefail
block=$1 netlist=$2 sdc=$3 config=$4 work=$5
shift 5

router=$(command -v laypnr) || { echo "pnr: laypnr not found" >&2; exit 2; }
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: no flow in FLOW_HOME" >&2; exit 2; }
[ -s "$netlist" ] || { echo "pnr: no netlist $netlist" >&2; exit 2; }

mkdir -p "$work"
work=$(cd "$work" && pwd -P)
config=$(cd "$(dirname "$config")" && pwd -P)/$(basename "$config")
results=$work/results/asap7/$block/base
logs=$work/logs/asap7/$block/base
mkdir -p "$results" "$logs"

# The netlist goes in as the flow's synthesis result, and make is told that both
# files are up to date, so no stage before the floorplan runs.
cp "$netlist" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"

set +e
PNR_BLOCK=$block PNR_NETLIST=$results/1_2_yosys.v PNR_SDC=$(cd "$(dirname "$sdc")" && pwd -P)/$(basename "$sdc") \
  PNR_MACROS="$*" PNR_HOME=$(dirname "$config") \
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  OPENROAD_EXE="$router" NUM_CORES="${PNR_CORES:-2}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  "$results/6_final.v" > "$work/flow.log" 2>&1
status=$?
set -e
if [ $status -ne 0 ]; then
  tail -n 30 "$work/flow.log" >&2
  echo "pnr: $block stopped in the flow (make exit $status), see $work/flow.log" >&2
  exit 1
fi
echo "pnr: $block routed"

# A block that a parent places as a macro also gets its GDS and its abstract (LEF and one
# timing model for each corner). PNR_GDS alone stops at the merged GDS.
extra=""
[ "${PNR_GDS:-0}" = 1 ] && extra=$results/6_final.gds
[ "${PNR_ABSTRACT:-0}" = 1 ] && extra=generate_abstract
[ -n "$extra" ] || exit 0
set +e
PNR_BLOCK=$block PNR_NETLIST=$results/1_2_yosys.v PNR_SDC=$(cd "$(dirname "$sdc")" && pwd -P)/$(basename "$sdc") \
  PNR_MACROS="$*" PNR_HOME=$(dirname "$config") \
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  OPENROAD_EXE="$router" NUM_CORES="${PNR_CORES:-2}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  "$extra" > "$work/finish.log" 2>&1
status=$?
set -e
if [ $status -ne 0 ] || [ ! -s "$results/6_final.gds" ]; then
  tail -n 30 "$work/finish.log" >&2
  echo "pnr: $block has no GDS or abstract (make exit $status), see $work/finish.log" >&2
  exit 1
fi
if [ "$extra" = generate_abstract ]; then
  for view in "$block.lef" "${block}_WC.lib" "${block}_BC.lib"; do
    [ -s "$results/$view" ] || { echo "pnr: $block abstract has no $view" >&2; exit 1; }
  done
  echo "pnr: $block abstract written"
fi
echo "pnr: $block merged to GDS"
