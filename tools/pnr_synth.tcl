# =============================================================================
# pnr_synth.tcl : gatesyn synthesis of one unit for layout
# =============================================================================
# argv: top build_enum file_list sdc out_dir liberty..
# build_enum "-" leaves the unit's parameters at their defaults.

lassign $argv top build file_list sdc out_dir
set libraries [lrange $argv 5 end]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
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

set_design_rules -same_polarity

set parameters {}
if {$build ne "-"} {
  set parameters [list -parameter BUILD=dmp_pkg::$build]
}
read_rtl -top $top {*}$parameters {*}$sources
link_design $top
read_sdc $sdc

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
