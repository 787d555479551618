# =============================================================================
# pnr_synth.tcl : gatesyn synthesis of one unit for layout
# =============================================================================
# argv: top build_enum file_list sdc out_dir liberty..
# build_enum "-" leaves the unit's parameters at their defaults.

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
# Same aim as the full-chip synthesis. The stages folder lets the equivalence
# check pair the routed netlist with the RTL.
set_layout_estimate -figures {aim 0.9}
file mkdir $out_dir/stages
synthesize -stages $out_dir/stages
write_verilog $out_dir/$top.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
puts "==== results"
report_results
puts "==== area"
report_design_area
puts "==== cells"
report_cell_usage
puts "==== wns"
report_wns
puts "==== worst path"
report_checks
