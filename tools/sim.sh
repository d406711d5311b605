#!/usr/bin/env bash
# usage: tools/sim.sh FILELIST TOP SEED BUILD_DIR [PLUSARGS...]
set -euo pipefail
flist=$1 top=$2 seed=$3 out=$4
shift 4
mkdir -p "$out"
exec poppy sim -f "$flist" --top "$top" --seed "$seed" --cache "$out/cache" --timescale 1ns/1ps \
  --two-state=random:"$seed" "$@"
