# Router mend after detailed route

# Mend the markers that the detailed route left
set remaining [finish_route]
puts "route mend: $remaining violations remain"

# Count them again for the corner report
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
