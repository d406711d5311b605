#!/usr/bin/env bash
# usage: GL_NETLIST=NETLIST.f tools/gl_sim.sh FILELIST TOP SEED BUILD_DIR [PLUSARGS...]
# A netlist runs in four states from an unknown start, with the platform's cell models and
# no timing, so that a register without reset stays X until it is written.
set -uo pipefail
flist=$1 top=$2 seed=$3 out=$4
shift 4
[ -s "${GL_NETLIST:-}" ] || { echo "gl_sim: no netlist file list in GL_NETLIST" >&2; exit 2; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for model in "$cells"/*RVT*.v "$cells"/empty.v; do
  [ -f "$model" ] || { echo "gl_sim: missing cell models in $cells" >&2; exit 2; }
  models+=(-v "$model")
done
mkdir -p "$out"
rm -f "$out/status"
poppy sim -f "$GL_NETLIST" -f "$flist" "${models[@]}" --top "$top" --seed "$seed" --cache "$out/cache" --timescale 1ns/1ps \
  -nospecify -DLDB_NETLIST --status "$out/status" --status-ended "$@"
rc=$?
if [[ $rc -ne 0 ]] && [[ $(head -c 7 "$out/status" 2>/dev/null) == refused ]]; then
  exit 3
fi
exit $rc
