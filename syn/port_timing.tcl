# Port timing of a finished unit layout

set unit $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set report_file $::env(REPORTS_DIR)/6_port_timing.rpt
file delete -force $report_file

# Turn PORT_LATENCY into one value per corner, or none to keep the layout's own
set latency_text [string trim [expr {[info exists ::env(PORT_LATENCY)] ? $::env(PORT_LATENCY) : ""}]]
set latencies {}
if {[llength $latency_text] == 1} {
  foreach corner $::env(CORNERS) {
    dict set latencies $corner $latency_text
  }
} elseif {[llength $latency_text] > 1} {
  set latencies $latency_text
  foreach corner $::env(CORNERS) {
    if {![dict exists $latencies $corner]} {
      error "PORT_LATENCY gives no value for corner $corner"
    }
  }
}
foreach corner [dict keys $latencies] {
  if {![string is double -strict [dict get $latencies $corner]]} {
    error "PORT_LATENCY has no number for corner $corner"
  }
}

# Read the libraries of every corner
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

# Read the final layout, its constraints and its extracted parasitics
puts "port timing: $unit, reading $results/6_final.odb"
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Sort the clocks into port clocks and clocks with a tree
set virtual_clocks {}
set tree_clocks {}
foreach clock [all_clocks] {
  if {[get_property $clock is_virtual]} {
    lappend virtual_clocks [get_name $clock]
  } else {
    lappend tree_clocks [get_name $clock]
  }
}
if {[dict size $latencies] > 0 && [llength $virtual_clocks] == 0} {
  error "the constraints of $unit have no port clock to set"
}

# Return the worst slack line of one corner and check
proc corner_timing {corner check} {
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set worst [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
    -sort_by_slack]
  if {[llength $worst] == 0} {
    return "timing $corner $check no_paths"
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
  return [format "timing %s %s wns %.2f tns %.2f failing %d from %s to %s" \
    $corner $check $slack $total $count $start $end]
}

# Return the least and largest rising clock arrival at register and macro clock pins
proc tree_range {corner clock} {
  sta::redirect_string_begin
  report_clock_latency -clock $clock -corner $corner -digits 1
  set text [sta::redirect_string_end]
  set rising [string first "rise -> rise" $text]
  if {$rising < 0 || ![regexp -line -start $rising {^\s*(\S+)\s+(\S+)\s+latency\s*$} $text \
      -> least largest]} {
    error "no rising latency of $clock at $corner in:\n$text"
  }
  return [format "tree %s %s %.1f to %.1f" $corner $clock $least $largest]
}

set handle [open $report_file w]

# Time each corner, with its own port clock latency when one is given
foreach corner $::env(CORNERS) {
  if {[dict exists $latencies $corner]} {
    set latency [dict get $latencies $corner]
    foreach clock $virtual_clocks {
      set_clock_latency -source $latency [get_clocks $clock]
    }
    set line "latency $corner $latency [join $virtual_clocks ,]"
  } else {
    set line "latency $corner own [join $virtual_clocks ,]"
  }
  puts $handle $line
  puts "port timing: $unit, $line"

  foreach check {setup hold} {
    set line [corner_timing $corner $check]
    puts $handle $line
    puts "port timing: $unit, $line"
  }
  foreach clock $tree_clocks {
    set line [tree_range $corner $clock]
    puts $handle $line
    puts "port timing: $unit, $line"
  }
}

close $handle
puts "port timing: $unit, written to $report_file"
