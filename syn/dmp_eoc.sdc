# =============================================================================
# dmp_eoc.sdc : clock and port constraints, 480 MHz
# =============================================================================

# Clock
# ASAP7 libraries are in picoseconds.
set clock_period    2083
set clock_port      i_clk

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port delays
set input_max       400
set input_min       20
set output_max      400
set output_min      20

set clock_index     [lsearch [all_inputs] [get_ports $clock_port]]
set data_inputs     [lreplace [all_inputs] $clock_index $clock_index]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Exceptions
# The reset is not timed before placement because its net is unbuffered until
# the layout builds a tree for it. Its delays above still hold for the layout.
set_false_path -from [get_ports i_rst_n]
