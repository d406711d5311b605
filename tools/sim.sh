#!/usr/bin/env bash
# usage: tools/sim.sh FILELIST TOP SEED BUILD_DIR [PLUSARGS...]
# exits 3 when the design does not build, so that a caller can tell that from a failed test
set -uo pipefail
flist=$1 top=$2 seed=$3 out=$4
shift 4
mkdir -p "$out"
rm -f "$out/status"
poppy sim -f "$flist" --top "$top" --seed "$seed" --cache "$out/cache" --timescale 1ns/1ps \
  --two-state=random:"$seed" --status "$out/status" --status-ended "$@"
rc=$?
if [[ $rc -ne 0 ]] && [[ $(head -c 7 "$out/status" 2>/dev/null) == refused ]]; then
  exit 3
fi
exit $rc
