#!/usr/bin/env bash
# usage: syn/run_unit.sh HOOK UNIT LANES OUT_DIR [MACRO...]
set -euo pipefail
hook=$1 unit=$2 lanes=$3 out=$4
shift 4

if ! "$hook" "$unit" "$lanes" syn/synth.f syn/ldb.sdc "$out" "$@"; then
  echo "synth $unit LANES=$lanes failed"
  exit 1
fi

result=$out/result.txt
value() { sed -n "s/^$1=//p" "$result"; }
cells=$(value cells)
wns=$(value wns_ps)
if ! [[ $cells =~ ^[0-9]+$ && $wns =~ ^-?[0-9]+$ ]]; then
  echo "synth $unit LANES=$lanes gave no cell count or slack in $result"
  exit 1
fi

echo "synth $unit LANES=$lanes cells=$cells wns=$wns ps"

if ((wns < 0)); then
  echo "synth $unit LANES=$lanes misses the clock on $(value start) -> $(value end)"
  exit 1
fi
