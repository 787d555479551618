# =============================================================================
# synth.tcl : gatesyn synthesis of one build or unit with reports
# =============================================================================
# argv: full|unit top build_enum file_list sdc out_dir liberty..
# A unit run keeps its staged netlists for the equivalence check. A build_enum
# of "-" leaves the top's parameters at their defaults.

lassign $argv mode top build file_list sdc out_dir
set libraries [lrange $argv 6 end]

# Libraries and design
# ASAP7 platform settings: no fractional drive strengths, scan flops or
# integrated clock gates.
foreach library $libraries {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $library
}

set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file

# Registers keep their polarity so that equivalence checks can pair them.
set_design_rules -same_polarity
set parameters [expr {$build eq "-" ? {} : [list -parameter BUILD=dmp_pkg::$build]}]
read_rtl -top $top {*}$parameters {*}$sources
link_design $top
read_sdc $sdc

# Build
# The build aims at 90% of the period by its own layout estimate. It otherwise
# trades all spare time for area, and report_checks, which times with longer
# wires and less repair, then shows its latest paths 50 to 150 ps short. The
# period in the SDC and every report stay at the full clock.
set_layout_estimate -figures {aim 0.9}
if {$mode eq "unit"} {
  file mkdir $out_dir/stages
  synthesize -stages $out_dir/stages
} else {
  synthesize
}
write_verilog $out_dir/$top.v

# Reports
foreach {title command} {
  results        report_results
  area           report_design_area
  wns            report_wns
  tns            report_tns
  endpoints      {report_checks -path_count 100000 -format end}
  "worst path"   report_checks
  "failing paths" {report_checks -path_count 20 -slack_max 0}
} {
  puts "==== $title"
  {*}$command
}
