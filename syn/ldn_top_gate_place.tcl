# Loden-RL time gate registers beside the request timestamp pins

# Name the registers at both ends of the gate compare, with the count of each. The compare
# runs from the timestamp pins with the port's input budget, so the registers that take it
# and the limit it reads are fixed next to the pins before global placement. Otherwise the
# placer pulls the registers towards their loads and the compare towards the limit's driver.
set gate_registers {
  u_ingress.u_slot.gate_beat_q* 1
  u_ingress.u_slot.tready_port_q* 1
  u_ingress.u_slot.gate_limit* 64
}
set timestamp_bits {184 247}
set search_um 50.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc ldn_box_overlaps {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  return [expr {$ax0 < $bx1 && $bx0 < $ax1 && $ay0 < $by1 && $by0 < $ay1}]
}

proc ldn_site_free {cell_box taken} {
  foreach other $taken {
    if {[ldn_box_overlaps $cell_box $other]} {
      return 0
    }
  }
  return 1
}

# Find the centre of the placed timestamp pins
set pin_count 0
set x_sum 0.0
set y_sum 0.0
lassign $timestamp_bits first_bit last_bit
for {set bit $first_bit} {$bit <= $last_bit} {incr bit} {
  set bterm [$block findBTerm "s_req_tdata\[$bit\]"]
  if {$bterm eq "NULL"} {
    error "gate place: port s_req_tdata\[$bit\] not found"
  }
  set pin_box [$bterm getBBox]
  if {[$pin_box dx] == 0 && [$pin_box dy] == 0} {
    error "gate place: port s_req_tdata\[$bit\] is not placed"
  }
  set x_sum [expr {$x_sum + ([$pin_box xMin] + [$pin_box xMax]) / 2.0}]
  set y_sum [expr {$y_sum + ([$pin_box yMin] + [$pin_box yMax]) / 2.0}]
  incr pin_count
}
set target_x [expr {$x_sum / $pin_count}]
set target_y [expr {$y_sum / $pin_count}]
puts [format "gate place: timestamp pins centred at %.2f %.2f um" \
  [expr {$target_x / $dbu}] [expr {$target_y / $dbu}]]

# Find the registers of each pattern, exactly as many as named
set registers {}
foreach {pattern count} $gate_registers {
  set found [get_cells -quiet $pattern]
  if {[llength $found] != $count} {
    error "gate place: $pattern matches [llength $found] instances, expected $count"
  }
  foreach cell $found {
    set name [get_full_name $cell]
    set inst [$block findInst $name]
    if {$inst eq "NULL"} {
      error "gate place: instance $name not found in the layout"
    }
    lappend registers $inst
  }
}

# Collect the fixed cells and blockages that the registers must not overlap
set search [expr {round($search_um * $dbu)}]
set window [list [expr {round($target_x) - $search}] [expr {round($target_y) - $search}] \
  [expr {round($target_x) + $search}] [expr {round($target_y) + $search}]]
set taken {}
foreach inst [$block getInsts] {
  if {[$inst getPlacementStatus] ni {FIXED FIRM LOCKED COVER}} {
    continue
  }
  set box [$inst getBBox]
  set inst_box [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  if {[ldn_box_overlaps $inst_box $window]} {
    lappend taken $inst_box
  }
}
foreach blockage [$block getBlockages] {
  set box [$blockage getBBox]
  lappend taken [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}

# Take the rows near the pins
set rows {}
foreach row [$block getRows] {
  set box [$row getBBox]
  if {[ldn_box_overlaps [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] $window]} {
    lappend rows $row
  }
}

# Fix each register on the free site nearest the pins, in the row's own orientation
foreach inst $registers {
  set master [$inst getMaster]
  set width [$master getWidth]
  set best {}
  foreach row $rows {
    set box [$row getBBox]
    if {[$master getHeight] != [$box dy]} {
      continue
    }
    set site_width [[$row getSite] getWidth]
    set row_x [$box xMin]
    set distance_y [expr {abs(([$box yMin] + [$box yMax]) / 2.0 - $target_y)}]
    set first [expr {max(0, int(ceil(($target_x - $search - $row_x) / double($site_width))))}]
    set last [expr {min(([$box xMax] - $width - $row_x) / $site_width,
      int(floor(($target_x + $search - $row_x) / double($site_width))))}]
    set nearest [expr {round(($target_x - $width / 2.0 - $row_x) / double($site_width))}]
    set nearest [expr {min(max($nearest, $first), $last)}]

    # Walk out from the site nearest the pins until one is free or farther than the best
    for {set step 0} {$nearest - $step >= $first || $nearest + $step <= $last} {incr step} {
      set found 0
      foreach site [list [expr {$nearest - $step}] [expr {$nearest + $step}]] {
        if {$site < $first || $site > $last} {
          continue
        }
        set x [expr {$row_x + $site * $site_width}]
        set distance [expr {abs($x + $width / 2.0 - $target_x) + $distance_y}]
        if {$best ne {} && $distance >= [lindex $best 0]} {
          continue
        }
        set cell_box [list $x [$box yMin] [expr {$x + $width}] [$box yMax]]
        if {[ldn_site_free $cell_box $taken]} {
          set best [list $distance $x $row $cell_box]
          set found 1
          break
        }
      }
      if {$found || ($best ne {} && $step * $site_width + $distance_y >= [lindex $best 0])} {
        break
      }
    }
  }
  if {$best eq {}} {
    error "gate place: no free site for [$inst getName] within $search_um um of the pins"
  }

  lassign $best distance x row cell_box
  set location [list [expr {double($x) / $dbu}] [expr {double([[$row getBBox] yMin]) / $dbu}]]
  # Fixed before global placement, so that the placer builds the compare around it
  place_inst -name [$inst getName] -location $location -orientation [$row getOrient] -status FIRM
  lappend taken $cell_box
  puts [format "gate place: %s at %.3f %.3f um" [$inst getName] {*}$location]
}

# Keep them at their size, since the legalizer cannot move a fixed cell that has grown
set_dont_touch [get_cells [lmap inst $registers {$inst getName}]]
