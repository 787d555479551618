# =============================================================================
# dmp_layout.sdc : layout constraints of every unit, 480 MHz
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
set output_load     2.0
set port_driver     BUFx2_ASAP7_75t_R

set clock_index     [lsearch [all_inputs] [get_ports $clock_port]]
set data_inputs     [lreplace [all_inputs] $clock_index $clock_index]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load         $output_load [all_outputs]

# Design rules
# The reset reaches every control flop. The fan-out limit has the layout
# build a buffer tree for it, and for the other wide enables, after placement.
set_max_fanout      32 [current_design]

# Exceptions
# The reset net is unbuffered until placement, so it is not timed before the
# clock tree. The clock tree step takes this exception back (pre_cts.tcl), and
# the reset is timed from there to the end with the port delays above.
set_false_path -from [get_ports i_rst_n]
