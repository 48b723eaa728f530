# Unit sizes and slow-corner timing of a synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file [file join $::env(REPORTS_DIR) gd_units.txt]
set handle [open $report_file w]

proc say {handle text} {
  puts $text
  puts $handle $text
}

# Count cells, flip-flops and macros under each unit instance
set counts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    set kind macro
  } elseif {[$master isSequential]} {
    set kind flop
  } else {
    set kind logic
  }
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {^(g_port\[\d+\]\.u_[a-z]+|u_[a-z]+)[./]} $name -> unit]} {
    set unit top
  }
  dict incr counts "$unit,cells"
  dict incr counts "$unit,$kind"
}

set units [lsort -unique [lmap key [dict keys $counts] {lindex [split $key ,] 0}]]
say $handle [format "%-20s %10s %10s %8s" unit cells flops macros]
set totals {0 0 0}
foreach unit $units {
  set row {}
  foreach kind {cells flop macro} {
    lappend row [expr {[dict exists $counts "$unit,$kind"] ? [dict get $counts "$unit,$kind"] : 0}]
  }
  say $handle [format "%-20s %10d %10d %8d" $unit {*}$row]
  set totals [lmap total $totals value $row {expr {$total + $value}}]
}
say $handle [format "%-20s %10d %10d %8d" total {*}$totals]

# Time the netlist before placement, data paths apart from the reset net, which is one
# unbuffered net until the layout flow buffers it
foreach group {clk_i asynchronous} {
  set paths [find_timing_paths -path_group $group -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    error "report: no $group paths to time"
  }
  set path [lindex $paths 0]
  say $handle [format "worst %s slack: %.1f ps (%s to %s)" $group [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $handle
report_checks -path_delay max -path_group clk_i -group_path_count 5 -format full_clock_expanded \
  > [file join $::env(REPORTS_DIR) gd_paths.txt]
puts "report: [file normalize $report_file]"
