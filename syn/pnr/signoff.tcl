# =============================================================================
# signoff.tcl : per-corner slacks, cells and wiring after routing
# =============================================================================

set ::signoff_report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
proc signoff_line {name value} {
  puts $::signoff_report [format "%-24s %s" $name $value]
}

# Cells and macros, without fillers, taps and end caps
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || ([string match "CORE_*" $type] && $type ne "CORE")
      || [string match "ENDCAP*" $type] || [string match "TAPCELL*" [$master getName]]} continue
  incr [expr {$type eq "BLOCK" ? "macros" : "cells"}]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
signoff_line "design" $::env(DESIGN_NAME)
signoff_line "cells" $cells
signoff_line "macros" $macros
signoff_line "area_um2" [format "%.1f" $area]

# Slack by corner, and of the reset paths, which have no exception left here
set reset_port [get_ports i_rst_n]
foreach corner $::env(CORNERS) {
  signoff_line "setup_slack_$corner" [format "%.1f" [worst_slack -max -corner $corner]]
  signoff_line "hold_slack_$corner" [format "%.1f" [worst_slack -min -corner $corner]]
}
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set paths [find_timing_paths -from $reset_port -path_delay $delay -scenes $corner]
    signoff_line "reset_${side}_slack_$corner" \
      [expr {[llength $paths] ? [format "%.1f" [get_property [lindex $paths 0] slack]] : "untimed"}]
  }
}
signoff_line "reset_endpoints" [llength [find_timing_paths -from $reset_port -path_delay max \
  -group_path_count 1000000 -endpoint_path_count 1]]

# A signal net with two or more terminals and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {![$net isSpecial] && [$net getSigType] ni {POWER GROUND}
      && [llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line "unrouted_nets" $unrouted
signoff_line "design_is_routed" [design_is_routed]
close $::signoff_report
