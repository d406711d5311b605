# sign-off figures per corner, read by pnr/check_layout.py
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc format_slack { value } {
  if { $value eq "" || abs($value) > 1e29 } { return none }
  return [format %.1f $value]
}

# worst slack of one kind at one corner, over the asynchronous pins when async is set
proc kind_slack { delay corner async } {
  if { $async } {
    set pins [all_registers -async_pins]
    if { [llength $pins] == 0 } { return none }
    set paths [find_timing_paths -path_delay $delay -to $pins -corner $corner -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } { return none }
    return [format_slack [get_property [lindex $paths 0] slack]]
  }
  return [format_slack [worst_slack -$delay -corner $corner]]
}

foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [kind_slack max $corner 0]"
  puts $report "corner $corner hold [kind_slack min $corner 0]"
  puts $report "corner $corner recovery [kind_slack max $corner 1]"
  puts $report "corner $corner removal [kind_slack min $corner 1]"
}

# routing
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  incr signal_nets
  if { [$net getWire] eq "NULL" } { incr unrouted }
}
puts $report "signal nets $signal_nets"
puts $report "unrouted nets $unrouted"
close $report
