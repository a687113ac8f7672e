# Synthesis and timing in gatesyn
# Words: top, file list, constraints, output folder, threads, stages folder or "".
# Liberty files and barred cells come from SYNTH_LIBS and SYNTH_DONT_USE.

lassign $argv top filelist constraints out threads stages

# Expand a file list and the lists it includes
proc list_files {path} {
  set handle [open $path]
  set words [regsub -all -line {(#|//).*$} [read $handle] ""]
  close $handle
  set files {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      lappend files {*}[list_files [lindex $words $index]]
    } else {
      lappend files $word
    }
  }
  return $files
}

# Read the cells, then the macros, so the first library sets the units
foreach library $::env(SYNTH_LIBS) {
  read_liberty $library
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $threads
set_design_rules -same_polarity

read_rtl -top $top -ignore_assertions {*}[list_files $filelist]
read_sdc $constraints
# Keep the inner stages when asked, to guide the equivalence checker
if {$stages ne ""} {
  file delete -force $stages
  synthesize -stages $stages
} else {
  synthesize
}

# Write the netlist and the reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_estimate > $out/estimate.txt
report_cell_usage -flat > $out/cells.txt
report_checks -path_count 20 > $out/worst_paths.txt
report_checks -slack_max 0 -path_count 1000000 -format end > $out/failing_ends.txt

# Give the worst path of each failing register family, with indexes dropped
set handle [open $out/failing_ends.txt]
set failing [split [read $handle] "\n"]
close $handle
set families {}
set family_limit 100
close [open $out/family_paths.txt w]
foreach line $failing {
  if {![regexp {^Endpoint (\S+), slack \S+, from (\S+)} $line -> end start]} {
    continue
  }
  set key {}
  foreach name [list $start $end] {
    lappend key [regsub -all {\[[0-9]+\]} [regsub {\$_\w+/\w+$} $name ""] {[*]}]
  }
  if {[dict exists $families $key] || [dict size $families] >= $family_limit} {
    continue
  }
  dict set families $key 1
  set end_object [get_pins -quiet $end]
  if {$end_object eq ""} {
    set end_object [get_ports $end]
  }
  report_checks -to $end_object >> $out/family_paths.txt
}

# List the macros and every cell without a Liberty model
set handle [open $out/boxes.txt w]
foreach cell [get_cells *] {
  if {[get_property $cell liberty_cell] eq ""} {
    puts $handle "unmapped [get_full_name $cell] [get_property $cell ref_name]"
  } elseif {[get_property $cell is_macro]} {
    puts $handle "macro [get_full_name $cell] [get_property $cell ref_name]"
  }
}
close $handle
