# Corner timing and routing of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl

# Insist on both corners, the slow one for setup and the fast one for hold
if {![info exists ::env(CORNERS)] || [lsort $::env(CORNERS)] ne {BC WC}} {
  error "the flow must define the corners WC and BC, not '[expr {[info exists ::env(CORNERS)] ? $::env(CORNERS) : {}}]'"
}
load_design 6_final.odb 6_final.sdc

# Time the routed design with its extracted parasitics
set spef_file [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef_file]} {
  error "$spef_file is missing, so the layout cannot be timed"
}
set_propagated_clock [all_clocks]
read_spef $spef_file

set report_file [file join $::env(REPORTS_DIR) gd_corners.txt]
set handle [open $report_file w]

proc say {handle key value} {
  puts "pnr_corners: $key $value"
  puts $handle "$key $value"
}

# Count logic cells and macros, leaving out fill, tap and other physical-only cells
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
say $handle cells $cells
say $handle macros $macros

# Measure the core
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]
say $handle core_area_um2 [format %.1f $core_area]

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
say $handle unrouted_nets $unrouted

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  say $handle "setup_ws_$corner" [format %.2f [sta::worst_slack -corner $corner -max]]
  say $handle "setup_tns_$corner" [format %.2f [sta::total_negative_slack -corner $corner -max]]
  say $handle "hold_ws_$corner" [format %.2f [sta::worst_slack -corner $corner -min]]
  say $handle "hold_tns_$corner" [format %.2f [sta::total_negative_slack -corner $corner -min]]
}
say $handle time_unit [sta::unit_scale_abbreviation time][sta::unit_suffix time]

close $handle
