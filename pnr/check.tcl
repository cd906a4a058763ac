# =============================================================================
# check.tcl
# Post-route checks of one unit at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
# The final SDC is written after extraction, so a run that stops there
# leaves the one of the fill step, which holds the same constraints.
set sdc_name 6_final.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc_name]} { set sdc_name 6_1_fill.sdc }
load_design 6_final.odb $sdc_name

# Extraction stops on a layout with shorts and writes no parasitics. The
# slacks are then taken from global-route estimates under names of their
# own (est_setup_WC and so on), which grade.sh does not accept, so the unit
# still fails.
set_propagated_clock [all_clocks]
set spef_path $::env(RESULTS_DIR)/6_final.spef
set extracted [file exists $spef_path]
if {$extracted} {
  read_spef $spef_path
  set prefix ""
} else {
  estimate_parasitics -global_routing
  set prefix est_
}

set out_path $::env(REPORTS_DIR)/pnr_check.txt
file delete -force $out_path
set results {}

# -----------------------------------------------------------------------------
# Cells and area, physical-only cells left out
# -----------------------------------------------------------------------------

set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set physical  [find_physical_only_masters]
set cells     0
set area      0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} { continue }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
lappend results cells $cells area_um2 [format %.1f $area]

# -----------------------------------------------------------------------------
# Unrouted signal nets
# -----------------------------------------------------------------------------

set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}
lappend results unrouted $unrouted

# -----------------------------------------------------------------------------
# Router DRC violations left after the last iteration
# -----------------------------------------------------------------------------

set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_path]} {
  set drc 0
  set channel [open $drc_path r]
  while {[gets $channel line] >= 0} {
    if {[string match "violation type:*" [string trim $line]]} { incr drc }
  }
  close $channel
  lappend results drc $drc
}

# -----------------------------------------------------------------------------
# Worst setup and hold slack per corner (ps)
# -----------------------------------------------------------------------------

# The scene query answers in seconds
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $min_max]
    lappend results $prefix${check}_$corner [format %.1f [expr {$slack * 1e12}]]
    report_checks -path_delay $min_max -scenes $corner -group_path_count 5 \
      -format full_clock_expanded -digits 1 > $::env(REPORTS_DIR)/pnr_${check}_$corner.rpt
  }
}

set channel [open $out_path w]
foreach {name value} $results {
  puts $channel [format "%-10s %s" $name $value]
}
close $channel
