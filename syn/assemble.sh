#!/usr/bin/env bash
# usage: syn/assemble.sh SYN_HOOK STA_HOOK LANES OUT_DIR TREE -- MACRO...
# TREE is a list of module[:child,child] in build order, ldb_top last
set -euo pipefail
syn_hook=$1 sta_hook=$2 lanes=$3 out=$4 tree=$5
shift 5
[[ ${1:-} == -- ]] && shift
macros=("$@")
limit=${SYN_MEMORY_LIMIT:-7000000000}
upd=$((lanes / 4 < 16 ? lanes / 4 : 16))
period=$(sed -n 's/^set clock_period *//p' syn/ldb.sdc)

mkdir -p "$out"
summary=$out/blocks.txt
: > "$summary"
failed=()

block_dir() { echo "$out/blocks/$1"; }

# a block is rebuilt when a file that it reads, or a script that builds it, has changed
fresh() {
  local dir=$1 module=$2 child file
  shift 2
  [ -f "$dir/done" ] || return 1
  for file in $(python3 syn/sources.py "$module" "$@") syn/ldb.sdc syn/port_model.py \
    "$syn_hook" "$sta_hook" "$(dirname "$syn_hook")"/*.sh; do
    [ "$file" -nt "$dir/done" ] && return 1
  done
  for child in "$@"; do
    [ "$(block_dir "$child")/done" -ot "$dir/done" ] || return 1
  done
}

for entry in $tree; do
  module=${entry%%:*}
  children=()
  [[ $entry == *:* ]] && IFS=, read -r -a children <<< "${entry#*:}"
  dir=$(block_dir "$module")

  # a parent cannot run without the models of its children
  missing=""
  box_libs=()
  for child in "${children[@]}"; do
    model=$(block_dir "$child")/model.lib
    if [ -s "$model" ] && [ -f "$(block_dir "$child")/done" ]; then
      box_libs+=("$model")
    else
      missing="$missing $child"
    fi
  done
  if [ -n "$missing" ]; then
    echo "synth $module LANES=$lanes not run, missing units:$missing"
    failed+=("$module")
    continue
  fi

  if fresh "$dir" "$module" "${children[@]}"; then
    echo "synth $module LANES=$lanes up to date"
  else
    rm -f "$dir/done"
    parameters=""
    [[ $module == ldb_mimo_grad ]] && parameters="UPD=$upd"
    [[ $module == ldb_capture_group ]] && parameters="ROW_W=$((24 * lanes))"
    [[ " ${SYN_NO_LANES:-} " == *" $module "* ]] && parameters=none
    start=$(date +%s)
    if ! SYN_BOXES="${children[*]}" SYN_BOX_LIBS="${box_libs[*]}" SYN_PARAMETERS="$parameters" \
      prlimit --as="$limit" "$syn_hook" "$module" "$lanes" syn/synth.f syn/ldb.sdc "$dir" "${macros[@]}"; then
      echo "synth $module LANES=$lanes failed under a memory limit of $((limit / 1000000000)) GB; see $dir/synth.log"
      failed+=("$module")
      continue
    fi
    if ! prlimit --as="$limit" "$sta_hook" ports "$module" "$dir/netlist.v" syn/ldb.sdc "$dir/ports.txt" \
      "${macros[@]}" -- "${box_libs[@]}" \
      || ! python3 syn/port_model.py --cell "$module" --ports "$dir/ports.txt" --period "$period" \
        --area "$(sed -n 's/^area=//p' "$dir/result.txt")" --out "$dir/model.lib"; then
      echo "synth $module LANES=$lanes gave no timing model"
      failed+=("$module")
      continue
    fi

    # paths into and between the children, timed from their models with ideal clocks
    if ((${#children[@]})); then
      through=""
      [[ $module == ldb_top ]] && through=${SYN_TOP_THROUGH:-}
      if ! STA_THROUGH="$through" prlimit --as="$limit" "$sta_hook" time "$module" "$dir/netlist.v" syn/ldb.sdc "$dir/sta" \
        "${macros[@]}" -- "${box_libs[@]}"; then
        echo "synth $module LANES=$lanes could not be timed with its units"
        failed+=("$module")
        continue
      fi
      echo "sta_wns_ps=$(sed -n 's/^wns_ps=//p' "$dir/sta/result.txt")" >> "$dir/result.txt"
    fi
    echo "lanes=$lanes" >> "$dir/result.txt"
    echo "seconds=$(($(date +%s) - start))" >> "$dir/result.txt"
    touch "$dir/done"
  fi

  value() { sed -n "s/^$1=//p" "$dir/result.txt"; }
  if [[ $(value lanes) != "$lanes" ]]; then
    echo "synth $module was built at LANES=$(value lanes), narrower than the top"
    failed+=("$module")
    continue
  fi
  wns=$(value wns_ps)
  sta_wns=$(value sta_wns_ps)
  if [[ $wns == none ]]; then
    wns=$sta_wns
  fi
  if ! [[ $wns =~ ^-?[0-9]+$ ]]; then
    echo "synth $module LANES=$lanes has no slack in $dir/result.txt"
    failed+=("$module")
    continue
  fi
  printf '%s %s %s %s %s %s %s %s\n' "$module" "$(value lanes)" "$(value cells)" "$(value area)" \
    "$wns" "${sta_wns:-none}" "$(value start)" "$(value end)" >> "$summary"
  echo "synth $module LANES=$lanes cells=$(value cells) wns=$wns ps${sta_wns:+ (with its units $sta_wns ps)}"
done

if ((${#failed[@]})); then
  echo "synth ldb_top LANES=$lanes incomplete, failed:${failed[*]/#/ }"
  exit 1
fi

# link every block netlist under the top and check that nothing is missing
top_dir=$(block_dir ldb_top)
netlists=()
for entry in $tree; do
  netlists+=("$(block_dir "${entry%%:*}")/netlist.v")
done
cat "${netlists[@]}" > "$out/linked.v"

python3 syn/link_report.py --lanes "$lanes" --linked "$out/linked.v" --blocks "$summary" \
  --top-timing "$top_dir/sta" --out "$out/report.txt" "${macros[@]}"
