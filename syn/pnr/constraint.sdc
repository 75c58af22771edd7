set period 2500
create_clock -name clk -period $period [get_ports clk]

# PORT BUDGETS
# Every port gets the flow's customary 20% of the period on the far side of
# the unit boundary. Whole paths between units are timed by make synth.
# Outputs must hold for 20 ps after the edge, and inputs are assumed to hold
# as long, so the minimum budgets of two neighbouring units agree.
set max_delay [expr {0.2 * $period}]
set min_delay 20
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $max_delay -clock clk $inputs
set_input_delay -min $min_delay -clock clk $inputs
set_output_delay -max $max_delay -clock clk $outputs
set_output_delay -min [expr {-$min_delay}] -clock clk $outputs

# rst is synchronous and is timed like any other input, with no exception,
# because every register must leave reset in the same cycle. The flow buffers
# its net before timing repair.

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs
