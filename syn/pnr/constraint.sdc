set period 2500
create_clock -name clk -period $period [get_ports clk]

# PORT BUDGETS
# The maximum delay of each port comes from the whole-design timing of make
# synth LAYOUT=1, which splits every net between blocks so that the two sides
# add up to one period (GSL_BUDGET, the block's fragment). A port on no timed
# path there, or one that only passes through the block, keeps 20% of the
# period, and the fragment lists it in a comment.
# Outputs must hold for 20 ps and inputs are assumed to hold as long, so the
# minimum budgets of two neighbouring units agree.
#
# Port delays are taken from the clock at one register of the unit, not from
# the ideal edge, because the neighbouring unit launches from its own clock
# tree. Its insertion delay is credited at each corner as equal to this
# unit's own. The tree of u_credit gives 101 to 111 ps at WC and 54 to 58 ps
# at BC, so a fixed minimum delay would be wrong at one of the two corners.
# Before clock tree synthesis the clock is ideal and the delays are from the
# edge. The chip's clock tree has to balance the units' insertion delays to
# within the 20 ps hold budget.
set registers [get_cells -filter "ref_name=~DFF*" *]
if { [llength $registers] == 0 } {
  error "no register to take the port delays from"
}
set reference [get_pins -of_objects [lindex $registers 0] -filter "name==CLK"]
set max_delay [expr {0.2 * $period}]
set min_delay 20
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $max_delay -clock clk -reference_pin $reference $inputs
set_input_delay -min $min_delay -clock clk -reference_pin $reference $inputs
set_output_delay -max $max_delay -clock clk -reference_pin $reference $outputs
set_output_delay -min [expr {-$min_delay}] -clock clk -reference_pin $reference $outputs
source $::env(GSL_BUDGET)

# rst is synchronous and is timed like any other input, with no exception,
# because every register must leave reset in the same cycle. The flow buffers
# its net before timing repair.

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs
