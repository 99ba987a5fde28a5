# Loden-RL synthesis
#
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR [NAME=VALUE...], from tools/synth.sh
# Libraries, LEF files, constraints, barred cells, the register array limit
# and threads come from the environment: SYNTH_LIBS, SYNTH_LEFS, SYNTH_SDC,
# SYNTH_DONT_USE, SYNTH_MEMORY_MAX_BITS and SYNTH_THREADS.

if {[llength $argv] < 3} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR \[NAME=VALUE...\]"
  exit 2
}
lassign $argv top file_list out_dir
set overrides [lrange $argv 3 end]

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth: $name is not set"
    exit 2
  }
  return [string trim $::env($name)]
}

# Expand a file list as -F does: paths count from the list's folder
proc expand_list {path sources_var defines_var params_var includes_var} {
  upvar $sources_var sources $defines_var defines $params_var params $includes_var includes
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel

  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }

  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F - -f {
        incr i
        set nested [lindex $words $i]
        if {$word eq "-F" && [file pathtype $nested] eq "relative"} {
          set nested [file join $base $nested]
        }
        expand_list $nested sources defines params includes
      }
      -G* {
        set value [string range $word 2 end]
        if {$value eq ""} {
          incr i
          set value [lindex $words $i]
        }
        lappend params $value
      }
      -D* {
        lappend defines [string range $word 2 end]
      }
      +define+* {
        foreach item [lrange [split $word +] 2 end] {
          if {$item ne ""} {
            lappend defines $item
          }
        }
      }
      +incdir+* {
        foreach item [lrange [split $word +] 2 end] {
          if {$item ne ""} {
            lappend includes [file join $base $item]
          }
        }
      }
      -* - +* {
        puts stderr "synth: $path: option $word is not understood"
        exit 2
      }
      default {
        lappend sources [file join $base $word]
      }
    }
  }
}

set sources {}
set defines {}
set params {}
set includes {}
expand_list $file_list sources defines params includes
lappend params {*}$overrides

file mkdir $out_dir
puts "synth: $top from $file_list, [llength $sources] files"
if {[llength $params] > 0} {
  puts "synth: parameters $params"
}

# Read cells and macros; the first library sets the time unit
set_thread_count [setting SYNTH_THREADS]
read_liberty [setting SYNTH_LIBS]
read_lef [setting SYNTH_LEFS]
set_dont_use [setting SYNTH_DONT_USE]
set_memory_limit [setting SYNTH_MEMORY_MAX_BITS]

# Name the design
set read_options [list -top $top -ignore_assertions]
foreach item $defines {
  lappend read_options -define $item
}
foreach item $params {
  lappend read_options -parameter $item
}
foreach item $includes {
  lappend read_options -include $item
}
read_rtl {*}$read_options $sources

# Write the reference for the equivalence check, macros as boxes
set stage_options {}
if {[info exists ::env(SYNTH_EQUIV)] && $::env(SYNTH_EQUIV) eq "1"} {
  puts "synth: writing the reference and the stages for eqcheck"
  write_reference -findings $out_dir/ref.findings $out_dir/ref.v
  file delete -force $out_dir/stages
  set stage_options [list -stages $out_dir/stages]
}

if {[info exists ::env(SYNTH_EFFORT)] && [string trim $::env(SYNTH_EFFORT)] ne ""} {
  lappend stage_options -effort [string trim $::env(SYNTH_EFFORT)]
}

# Keep register polarity so netlists compare with the RTL register by register
set_design_rules -same_polarity
set_reset_inputs rst_n

# Build against the constraints
set sdc [setting SYNTH_SDC]
read_sdc -read_dir [file dirname $sdc] $sdc
puts "synth: building"
synthesize {*}$stage_options

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 3 > $out_dir/worst_path.txt
report_checks -path_count 50 -format end > $out_dir/endpoints.txt

# Time the request timestamp into the registers of the time gate, where the top has the port
set request_ports [get_ports -quiet s_req_tdata*]
if {[llength $request_ports] != 0} {
  report_checks -from $request_ports -path_count 3 > $out_dir/request_path.txt
}

# Time register and macro paths apart from the port budgets
set macros [get_cells -quiet -filter "is_macro==1" *]
set macro_pins [get_pins -quiet -of_objects $macros]
set launch [concat [all_registers -clock_pins] [get_pins -quiet -filter "is_clock==1" $macro_pins]]
set capture [concat [all_registers -data_pins] \
  [get_pins -quiet -filter "direction==input && is_clock==0" $macro_pins]]
puts "synth: [llength $macros] macros, [llength $launch] launch and [llength $capture] capture pins"
report_checks -from $launch -to $capture -path_count 3 > $out_dir/internal_path.txt

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# Take the worst path's ends and slack from a timing report
proc worst_path {file} {
  set text [read_text $file]
  set start none
  set end none
  set slack none
  regexp -line {^Endpoint ([^\s,]+), slack (\S+)} $text -> end slack
  regexp -line {^Startpoint ([^\s,]+),} $text -> start
  return [list $start $end $slack]
}

# Pull the figures out of the reports
set results [read_text $out_dir/results.txt]
foreach name {cells registers area {worst slack} {total negative slack}} {
  set figures($name) none
  regexp -line "^$name\\s+(\\S+)" $results -> figures($name)
}

set macro_area 0.0
foreach macro $macros {
  set macro_area [expr {$macro_area + [get_property $macro area]}]
}

lassign [worst_path $out_dir/worst_path.txt] start end slack
lassign [worst_path $out_dir/internal_path.txt] internal_start internal_end internal_slack

set summary [open $out_dir/summary.txt w]
puts $summary "top                   $top"
puts $summary "parameters            [expr {[llength $params] ? [join $params { }] : {defaults}}]"
puts $summary "cells                 $figures(cells)"
puts $summary "registers             $figures(registers)"
puts $summary "macros                [llength $macros]"
puts $summary "area_um2              $figures(area)"
puts $summary "macro_area_um2        [format %.1f $macro_area]"
puts $summary "netlist_slack_ps      $slack"
puts $summary "netlist_tns_ps        $figures(total negative slack)"
puts $summary "netlist_start         $start"
puts $summary "netlist_end           $end"
puts $summary "internal_slack_ps     $internal_slack"
puts $summary "internal_start        $internal_start"
puts $summary "internal_end          $internal_end"
close $summary
