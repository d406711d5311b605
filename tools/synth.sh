#!/usr/bin/env bash
# usage: tools/synth.sh TOP LANES FILELIST SDC OUT_DIR [MACRO...]
set -euo pipefail
top=$1 lanes=$2 flist=$3 sdc=$4 out=$5
shift 5
macros="$*"

here=$(cd "$(dirname "$0")" && pwd)
# shellcheck source=tools/libs.sh
source "$here/libs.sh"
threads=${SYN_THREADS:-$(nproc)}

# units built apart stay black boxes here and are timed from their own models
boxes=${SYN_BOXES:-}
libs="$corner_libs
$(macro_libs $macros)"
for lib in ${SYN_BOX_LIBS:-}; do
  libs="$libs
$lib"
done
for lib in $libs; do
  [ -f "$lib" ] || { echo "synth: missing library $lib" >&2; exit 2; }
done

dont_use=$(sed -n 's/^export DONT_USE_CELLS *+\{0,1\}= *//p' "$platform/config.mk" | tr '\n' ' ')
[ -n "${dont_use// /}" ] || { echo "synth: no DONT_USE_CELLS in $platform/config.mk" >&2; exit 2; }

mkdir -p "$out"
rm -f "$out"/{netlist.v,timing.txt,worst_path.txt,cells.txt,result.txt,synth.log,run.json}

cat > "$out/synth.tcl" <<'EOF'
lassign $argv top lanes flist sdc out threads
set libs [regexp -all -inline {\S+} $::env(SYN_LIBS)]
set dont_use [string trim $::env(SYN_DONT_USE)]

proc read_file_list {path} {
  global include_dirs sources
  set channel [open $path]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$|#.*$} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend include_dirs $dir }
      }
    } elseif {$word eq "-f"} {
      incr i
      read_file_list [lindex $words $i]
    } elseif {[string match -G* $word] || [string match -y* $word] || $word eq "-v"} {
      # parameters come from the caller, macro views from Liberty
      if {$word eq "-y" || $word eq "-v" || $word eq "-G"} { incr i }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "file list $path: unsupported option $word"
    } else {
      lappend sources $word
    }
  }
}

set include_dirs {}
set sources {}
read_file_list $flist

read_liberty $libs
set_dont_use $dont_use
set_thread_count $threads
set_design_rules -same_polarity

# SYN_PARAMETERS, where given, takes the place of LANES, for a module that has no LANES;
# none sets no parameter at all
set read_args [list -top $top]
set parameters [string trim $::env(SYN_PARAMETERS)]
if {$parameters eq ""} { set parameters [list LANES=$lanes] }
if {$parameters eq "none"} { set parameters {} }
foreach parameter $parameters { lappend read_args -parameter $parameter }
foreach box [string trim $::env(SYN_BOXES)] { lappend read_args -blackbox $box }
foreach dir $include_dirs { lappend read_args -include $dir }
read_rtl {*}$read_args $sources
read_sdc $sdc

# SYN_STAGES, where given, keeps the inner stages and hints for an equivalence check
set stages [string trim $::env(SYN_STAGES)]
if {$stages eq ""} { synthesize } else { synthesize -stages $stages }

write_netlist $out/netlist.v
report_cell_usage > $out/cells.txt
report_results > $out/timing.txt
report_estimate -path_count 1 > $out/worst_path.txt
report_checks -path_count 1 >> $out/worst_path.txt
EOF

set +e
SYN_LIBS="$libs" SYN_DONT_USE="$dont_use" SYN_BOXES="$boxes" SYN_PARAMETERS="${SYN_PARAMETERS:-}" \
  SYN_STAGES="${SYN_STAGES:-}" \
  gatesyn --run-record "$out/run.json" "$out/synth.tcl" "$top" "$lanes" "$flist" "$sdc" "$out" "$threads" \
  > "$out/synth.log" 2>&1
status=$?
set -e
if [ $status -ne 0 ]; then
  tail -n 20 "$out/synth.log" >&2
  echo "synth: $top LANES=$lanes ended with exit code $status" >&2
  exit 1
fi

# The slack is taken from FLOW-040, which times the netlist with the layout estimate.
# report_results times it unbuffered with ideal clocks and is kept only for reference.
estimate=$(grep -m1 '\[FLOW-040\]' "$out/synth.log" || true)
cells=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p' <<< "$estimate")
registers=$(sed -n 's/.* \([0-9]*\) of them registers.*/\1/p' <<< "$estimate")
area=$(sed -n 's/.*registers, area \([0-9.]*\);.*/\1/p' <<< "$estimate")
if [[ $estimate =~ is\ met\ with\ ([0-9]+)\ ps\ to\ spare ]]; then
  wns=${BASH_REMATCH[1]}
elif [[ $estimate =~ is\ missed\ by\ ([0-9]+)\ ps ]]; then
  wns=-${BASH_REMATCH[1]}
elif [[ -n ${SYN_BOXES:-} && $estimate =~ no\ timed\ path\ has\ logic ]]; then
  # only wires between black boxes, which the caller times from their models
  wns=none
else
  wns=
fi
latest=$(grep -m1 '\[FLOW-046\]' "$out/synth.log" || true)
[[ $wns == none ]] && latest="latest path runs from none to none"
start=$(sed -n 's/.*latest path runs from \([^ ]*\) to .*/\1/p' <<< "$latest")
end=$(sed -n 's/.*latest path runs from [^ ]* to \([^ ,;]*\).*/\1/p' <<< "$latest")

if [ -z "$cells" ] || [ -z "$wns" ] || [ -z "$start" ] || [ -z "$end" ] || [ ! -s "$out/netlist.v" ] || [ ! -s "$out/worst_path.txt" ]; then
  echo "synth: $top LANES=$lanes gave no netlist or no timing estimate; see $out/synth.log" >&2
  exit 1
fi

{
  echo "$estimate"
  echo "$latest"
} >> "$out/timing.txt"

cat > "$out/result.txt" <<EOF
cells=$cells
registers=$registers
area=$area
wns_ps=$wns
start=$start
end=$end
EOF
