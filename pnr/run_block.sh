#!/usr/bin/env bash
# usage: pnr/run_block.sh SYN_HOOK PNR_HOOK EQ_HOOK BLOCK LANES OUT_DIR [MACRO...]
set -uo pipefail
syn_hook=$1 pnr_hook=$2 eq_hook=$3 block=$4 lanes=$5 out=$6
shift 6
macros=("$@")
limit_s=${PNR_LIMIT_S:-2400}

# parameters as the assembled top sets them
parameters=""
[[ $block == ldb_mimo_grad ]] && parameters="UPD=$((lanes / 4 < 16 ? lanes / 4 : 16))"
[[ " ${SYN_NO_LANES:-} " == *" $block "* ]] && parameters=none

rm -rf "$out"
mkdir -p "$out"
result=$out/result.txt
echo "block=$block" > "$result"
echo "lanes=$lanes" >> "$result"
finish() {
  echo "$1=$2" >> "$result"
  echo "pnr $block LANES=$lanes: $1 $2"
}

# A parent of PNR_HIER places its laid-out blocks as macros, from the abstracts that their
# own runs wrote into the folder beside this one.
children=()
for entry in ${PNR_HIER:-}; do
  [[ ${entry%%:*} == "$block" ]] && IFS=, read -r -a children <<< "${entry#*:}"
done
views=() view_libs=()
for child in "${children[@]}"; do
  view=$(cd "$(dirname "$out")" && pwd -P)/${child}_l$lanes/flow/results/asap7/$child/base/$child
  for file in "$view.lef" "${view}_WC.lib" "${view}_BC.lib" "$(dirname "$view")/6_final.gds"; do
    if [ ! -s "$file" ]; then
      finish status no_abstract
      echo "pnr $block: no $file, run make pnr PNR_BLOCKS=$child first"
      exit 1
    fi
  done
  views+=("$view")
  view_libs+=("${view}_WC.lib")
done
echo "block_macros=${children[*]}" >> "$result"
abstract=0
[[ " ${PNR_MACRO_BLOCKS:-} " == *" $block "* ]] && abstract=1

# synthesis with the stages kept for the equivalence check
start=$(date +%s)
if ! SYN_STAGES=$out/syn/st SYN_PARAMETERS=$parameters SYN_BOXES="${children[*]}" SYN_BOX_LIBS="${view_libs[*]}" \
  syn/run_unit.sh "$syn_hook" "$block" "$lanes" "$out/syn" "${macros[@]}" > "$out/synth.txt" 2>&1; then
  cat "$out/synth.txt"
  finish status synthesis_failed
  exit 1
fi
echo "synth_seconds=$(($(date +%s) - start))" >> "$result"

# layout with the macros that the netlist holds
used=()
for macro in "${macros[@]}"; do
  grep -q "^ *$macro " "$out/syn/netlist.v" && used+=("$macro")
done
echo "macros=${used[*]}" >> "$result"
start=$(date +%s)
gds=0
((${#children[@]})) && gds=1
PNR_BLOCK_VIEWS="${views[*]}" PNR_ABSTRACT=$abstract PNR_GDS=$gds \
  timeout "$limit_s" "$pnr_hook" "$block" "$out/syn/netlist.v" syn/ldb.sdc pnr/config.mk "$out/flow" "${used[@]}"
status=$?
echo "layout_seconds=$(($(date +%s) - start))" >> "$result"
if [ $status -eq 124 ]; then
  finish status layout_timeout
  exit 1
elif [ $status -ne 0 ]; then
  finish status layout_failed
  exit 1
fi
((abstract)) && echo "abstract=written" >> "$result"
((gds || abstract)) && echo "gds=merged" >> "$result"
grep -h "^[0-9]_[0-9a-z_]* *[0-9]* *[0-9]*" "$out/flow/flow.log" \
  | awk '$3 > peak {peak = $3} END {print "peak_mb=" peak + 0}' >> "$result"

python3 pnr/check_layout.py --work "$out/flow" --block "$block" --out "$out/layout.txt"
checked=$?
grep -v '^block=' "$out/layout.txt" >> "$result"

# equivalence of the routed netlist, with the hints of synthesis
mkdir -p "$out/routed"
cp "$out/flow/results/asap7/$block/base/6_final.v" "$out/routed/netlist.v"
cp -r "$out/syn/st" "$out/routed/st"
start=$(date +%s)
if EQ_PARAMETERS=$parameters EQ_BOXES="${children[*]}" EQ_BOX_LIBS="${view_libs[*]}" "$eq_hook" "$block" "$lanes" syn/synth.f "$out/routed" "$out/equiv" "${macros[@]}" \
  > "$out/equiv.txt" 2>&1; then
  equivalence=equivalent
elif grep -q "exit 2" "$out/equiv.txt"; then
  equivalence=no_answer
else
  equivalence=not_equivalent
fi
echo "equiv_seconds=$(($(date +%s) - start))" >> "$result"
echo "equivalence=$equivalence" >> "$result"

if [ $checked -ne 0 ] || [ $equivalence != equivalent ]; then
  finish status failed
  exit 1
fi
finish status pass
