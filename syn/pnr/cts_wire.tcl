# MACRO CLOCK WIRES
# clock_tree_synthesis is wrapped so that long clock wires are split right
# after the tree is built, before the flow legalizes it and repairs hold.
# The flow offers no hook between those steps.
rename clock_tree_synthesis gsl_tree_synthesis

proc clock_tree_synthesis { args } {
  gsl_tree_synthesis {*}$args
  repair_clock_nets -max_wire_length $::env(GSL_CLOCK_WIRE)
}
