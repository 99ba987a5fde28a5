# Layout sign-off figures per corner

set report_file $::env(REPORTS_DIR)/corners.txt
set report [open $report_file w]

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$delay]
    puts $report [format "%-3s %-6s worst_slack_ps %.1f" $corner $check $slack]
  }
}

# Count nets left open by the router
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "unrouted_nets $open_nets"

# Count the router's remaining violations
set violations 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
}
puts $report "router_violations $violations"
close $report

puts "corner report: $report_file"
