# =============================================================================
# synth_read.tcl : gatesyn libraries and design read, shared
# =============================================================================

# Reads the Liberty files, then the sources of a file list with the top and
# its build. A build of "-" leaves the top's parameters at their defaults.
proc read_design {top build file_list sdc libraries} {

  # ASAP7 platform settings: no fractional drive strengths, scan flops or
  # integrated clock gates.
  set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

  foreach library $libraries {
    read_liberty -dont_use $dont_use $library
  }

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

  set parameters {}
  if {$build ne "-"} {
    set parameters [list -parameter BUILD=dmp_pkg::$build]
  }
  read_rtl -top $top {*}$parameters {*}$sources
  link_design $top
  read_sdc $sdc
}
