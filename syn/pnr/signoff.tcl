# =============================================================================
# signoff.tcl : per-corner slacks, cells and wiring after routing
# =============================================================================

set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

proc signoff_line {name value} {
  upvar report_file report_file
  puts $report_file [format "%-24s %s" $name $value]
}

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Fillers, taps and end caps are left out of the count and the area.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} continue
  set type [$master getType]
  if {[string match "CORE_*" $type] && $type ne "CORE"} continue
  if {[string match "ENDCAP*" $type]} continue
  if {[string match "TAPCELL*" [$master getName]]} continue
  if {$type eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
signoff_line "design" $::env(DESIGN_NAME)
signoff_line "cells" $cells
signoff_line "macros" $macros
signoff_line "area_um2" [format "%.1f" $area]

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  signoff_line "setup_slack_$corner" [format "%.1f" [worst_slack -max -corner $corner]]
  signoff_line "hold_slack_$corner" [format "%.1f" [worst_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Reset paths
# -----------------------------------------------------------------------------
# The reset has no exception left at this point. Its paths are reported on
# their own, with the count of endpoints that it reaches.
set reset_port [get_ports i_rst_n]
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set paths [find_timing_paths -from $reset_port -path_delay $delay -scenes $corner]
    if {[llength $paths] == 0} {
      signoff_line "reset_${side}_slack_$corner" "untimed"
    } else {
      signoff_line "reset_${side}_slack_$corner" \
        [format "%.1f" [get_property [lindex $paths 0] slack]]
    }
  }
}
set reset_paths [find_timing_paths -from $reset_port -path_delay max \
  -group_path_count 1000000 -endpoint_path_count 1]
set reset_endpoints [llength $reset_paths]
signoff_line "reset_endpoints" $reset_endpoints

# -----------------------------------------------------------------------------
# Wiring
# -----------------------------------------------------------------------------
# A signal net with two or more terminals and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} continue
  if {[$net getSigType] in {POWER GROUND}} continue
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line "unrouted_nets" $unrouted
signoff_line "design_is_routed" [design_is_routed]

close $report_file
