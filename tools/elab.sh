#!/usr/bin/env bash
# usage: tools/elab.sh FILELIST TOP LANES BUILD_DIR
set -euo pipefail
flist=$1 top=$2 lanes=$3 out=$4
mkdir -p "$out"
gatesyn lint --top "$top" --rules chip --no-latches -f "$flist" -G LANES="$lanes" \
  2>&1 | tee "$out/elab.log"
