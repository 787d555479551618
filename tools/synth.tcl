# =============================================================================
# synth.tcl : gatesyn synthesis of one build with reports
# =============================================================================
# argv: top build_enum file_list sdc out_dir liberty..

lassign $argv top build file_list sdc out_dir
set libraries [lrange $argv 5 end]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# ASAP7 platform settings: no fractional drive strengths, scan flops or
# integrated clock gates.
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

foreach library $libraries {
  read_liberty -dont_use $dont_use $library
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} continue
  lappend sources $line
}
close $list_file

# Registers keep their polarity so that equivalence checks can pair them.
set_design_rules -same_polarity

read_rtl -top $top -parameter BUILD=dmp_pkg::$build {*}$sources
link_design $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# The build aims at 90% of the period by its own layout estimate. It otherwise
# trades all spare time for area, and report_checks, which times with longer
# wires and less repair, then shows its latest paths 50 to 150 ps short. The
# period in the SDC and every report stay at the full clock.
set_layout_estimate -figures {aim 0.9}
synthesize
write_verilog $out_dir/$top.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
puts "==== results"
report_results
puts "==== area"
report_design_area
puts "==== wns"
report_wns
puts "==== tns"
report_tns
puts "==== endpoints"
report_checks -path_count 100000 -format end
puts "==== worst path"
report_checks
puts "==== failing paths"
report_checks -path_count 20 -slack_max 0
