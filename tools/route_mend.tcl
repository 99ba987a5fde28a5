# Router mend after detailed route

# Go on routing from the wires left, up to three more calls, while markers remain
set remaining [finish_route]
puts "route mend: $remaining violations remain after the first route"
for {set call 1} {$call <= 3 && $remaining > 0} {incr call} {
  detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1
  set remaining [finish_route]
  puts "route mend: $remaining violations remain after call $call"
}

# Count them again for the corner report
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
