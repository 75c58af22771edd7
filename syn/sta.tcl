# Environment: GSL_LIBS, GSL_MACRO_LIBS, GSL_NETLISTS, GSL_TOP, GSL_PERIOD,
# GSL_UNITS, GSL_PATHS, GSL_OUT, and GSL_BLOCKS and GSL_BUDGETS for the port
# budgets.

# READ
foreach lib [concat $::env(GSL_LIBS) $::env(GSL_MACRO_LIBS)] {
  read_liberty $lib
}
foreach netlist $::env(GSL_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(GSL_TOP)

# CONSTRAINTS
# The ports of gsl_top, rst among them, get 20% of the period outside.
set period $::env(GSL_PERIOD)
create_clock -name clk -period $period [get_ports clk]
set_input_delay [expr {0.2 * $period}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {0.2 * $period}] -clock clk [all_outputs]

# ENDPOINTS BY UNIT
# An endpoint belongs to the unit named by the first level of its path.
# Ports of the netlist top count as the unit "ports".
foreach unit $::env(GSL_UNITS) {
  set endpoints($unit) {}
}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set parts [split $name "/"]
  if { [llength $parts] > 2 && [info exists endpoints([lindex $parts 0])] } {
    lappend endpoints([lindex $parts 0]) $pin
  } else {
    lappend endpoints(top) $pin
  }
}
set endpoints(ports) [all_outputs]

# WORST PATHS
# Each unit gets a summary of its worst paths and the list of its failing
# endpoints, written with report redirection, and one full path.
set out $::env(GSL_OUT)
foreach unit [concat $::env(GSL_UNITS) top ports] {
  if { ![info exists endpoints($unit)] || [llength $endpoints($unit)] == 0 } {
    set file [open $out.$unit.summary.txt w]
    puts $file "no endpoints"
    close $file
    continue
  }
  report_checks -path_delay max -to $endpoints($unit) -group_path_count $::env(GSL_PATHS) \
    -endpoint_path_count 1 -format summary -digits 1 > $out.$unit.summary.txt
  report_checks -path_delay max -to $endpoints($unit) -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -format end -digits 1 > $out.$unit.failing.txt
  report_checks -path_delay max -to $endpoints($unit) -fields {fanout cap slew} \
    -digits 1 > $out.$unit.worst.txt
}

source syn/budget.tcl
exit
