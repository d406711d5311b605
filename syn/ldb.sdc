# times in ps, the unit of the ASAP7 libraries
set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
# Every port of a unit and of ldb_top is launched or captured by a register on clk,
# in the neighbouring unit or in the logic around the block. A fifth of the period is
# left at each port for that register's clock-to-output delay or setup time and for
# the route between the two blocks.
set port_budget [expr {0.2 * $clock_period}]

# The minimum delays assume the far register changes right at the clock edge and
# needs no more hold time than a register inside the block, so hold is repaired here
# and never relies on delay in the neighbour.
set port_hold 0

# rst_n is included on purpose. It comes from the reset synchronizer, and its release
# must meet recovery at every register it reaches.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_budget -clock clk $data_inputs
set_input_delay -min $port_hold -clock clk $data_inputs
set_output_delay -max $port_budget -clock clk [all_outputs]
set_output_delay -min $port_hold -clock clk [all_outputs]
