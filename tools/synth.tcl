# =============================================================================
# synth.tcl : gatesyn synthesis of one build with reports
# =============================================================================
# argv: top build_enum file_list sdc out_dir liberty..

lassign $argv top build file_list sdc out_dir
set libraries [lrange $argv 5 end]

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] synth_read.tcl]
read_design $top $build $file_list $sdc $libraries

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
