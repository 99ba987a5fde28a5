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

# Split the worst WC setup path into cell and wire delay. An input pin's
# increment is the wire that feeds it, an output pin's the cell that drives it.
sta::redirect_string_begin
report_checks -path_delay max -corner WC -fields {input_pins} -digits 1 -group_path_count 1
set path_text [sta::redirect_string_end]
set cell_ps 0.0
set wire_ps 0.0
set path_start ""
set path_end ""
foreach line [split $path_text "\n"] {
  if {[string match "*data arrival time*" $line]} {
    break
  }
  if {![regexp {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+[\^v]\s+(\S+)\s+\((\S+)\)} $line -> delay pin cell]} {
    continue
  }
  if {$path_start eq ""} {
    set path_start $pin
  }
  set path_end $pin
  set slash [string last "/" $pin]
  if {$cell in {in out} || $slash < 0} {
    set wire_ps [expr {$wire_ps + $delay}]
    continue
  }
  set inst [[ord::get_db_block] findInst [string range $pin 0 [expr {$slash - 1}]]]
  if {$inst eq "NULL"} {
    error "corner report: no instance for $pin on the worst path"
  }
  set iterm [$inst findITerm [string range $pin [expr {$slash + 1}] end]]
  if {[[$iterm getMTerm] getIoType] eq "INPUT"} {
    set wire_ps [expr {$wire_ps + $delay}]
  } else {
    set cell_ps [expr {$cell_ps + $delay}]
  }
}
if {$path_start eq ""} {
  error "corner report: no worst path parsed"
}
puts $report [format "WC     worst_path cell_ps %.1f wire_ps %.1f from %s to %s" $cell_ps $wire_ps \
  $path_start $path_end]
close $report

puts "corner report: $report_file"
