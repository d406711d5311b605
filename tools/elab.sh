#!/usr/bin/env bash
# usage: tools/elab.sh FILELIST TOP LANES BUILD_DIR
# the macro models are trusted and not judged, like library cells
set -euo pipefail
flist=$1 top=$2 lanes=$3 out=$4
mkdir -p "$out"
macros=()
for model in rtl/macros/*.v; do
  macros+=(--ours "$model")
done
gatesyn lint --top "$top" --rules chip --no-latches "${macros[@]}" -f "$flist" -G LANES="$lanes" \
  >"$out/elab.log" 2>&1 || { tail -n 30 "$out/elab.log"; exit 1; }
tail -n 3 "$out/elab.log"
