# =============================================================================
# pre_cts.tcl : time the reset from the clock tree on
# =============================================================================

unset_path_exceptions -from [get_ports i_rst_n]
puts "reset timing: false path from i_rst_n removed"
