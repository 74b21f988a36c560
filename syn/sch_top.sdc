# =============================================================================
# sch_top.sdc : clock and port constraints of the design
# =============================================================================

set clock_period 12.5

# The blocks around the design get 30% of the period for their own logic and
# wires at every port, which leaves 70% for the paths inside. The minimum
# delays are 0, so hold at the ports is checked as if a neighbouring register
# sat right at the pin.
set port_max [expr {0.3 * $clock_period}]
set port_min 0.0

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
set_input_delay -min $port_min -clock clk $data_inputs

# =============================================================================
# Outputs
# =============================================================================

set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]
