# =============================================================================
# sch_top.sdc : clock and port constraints of the design
# =============================================================================

set clock_period 12.5

# The blocks around the design get 30% of the period for their own logic and
# wires at every port, which leaves 70% for the paths inside.
set port_max [expr {0.3 * $clock_period}]

# Each input comes from a flip-flop of the same clock tree. Its clock arrives
# no earlier than the earliest flip-flop clock of any unit layout at the fast
# corner, 0.19 to 0.21 ns in sch_fm_agent, which is rounded down to allow for
# the spread between layout runs. Outputs keep a minimum delay of 0.
set clock_insertion 0.18
set port_min_in     $clock_insertion
set port_min_out    0.0

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clock_period [get_ports clk]

# =============================================================================
# Inputs
# =============================================================================

# rst_n is synchronous, so it is timed as a data input like the others.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max -clock clk $data_inputs
set_input_delay -min $port_min_in -clock clk $data_inputs

# =============================================================================
# Outputs
# =============================================================================

set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min_out -clock clk [all_outputs]
