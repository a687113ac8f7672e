# Sign-off figures per corner

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report_file w]

# Write the worst path and the total negative slack of one corner and check
proc corner_timing {handle corner check} {
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set worst [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
    -sort_by_slack]
  if {[llength $worst] == 0} {
    puts $handle "timing $corner $check no_paths"
    return
  }
  set path [lindex $worst 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]

  set total 0.0
  set count 0
  foreach failing [find_timing_paths -corner $corner -path_delay $delay -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
    set total [expr {$total + [get_property $failing slack]}]
    incr count
  }
  puts $handle [format "timing %s %s wns %.2f tns %.2f failing %d from %s to %s" \
    $corner $check $slack $total $count $start $end]
}

# Time every corner on the extracted parasitics
foreach corner $::env(CORNERS) {
  corner_timing $handle $corner setup
  corner_timing $handle $corner hold
}

# Count signal nets that have two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $handle "unrouted_net [$net getName]"
    }
  }
}
puts $handle "nets $signal_nets unrouted $unrouted"

# Count the cells and the area of the final layout
set cells 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[string match FILLER* [$master getName]] || [string match DECAP* [$master getName]] ||
      [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set units [[$block getTech] getDbUnitsPerMicron]
puts $handle [format "cells %d area %.1f" $cells [expr {$area / ($units * $units)}]]

close $handle
puts "Sign-off figures written to $report_file"
