# CUT CHILDREN
# Each child named in GSL_CUT is taken out of the block, and its ports become
# ports of the block (u_row0_merge_img for port merge_img of u_row0). A net that
# runs straight between the child and a port of the block is wired to the
# child at the next level up, so it does not pass through the block. Such a
# child input is dropped (a clock output would be wrong besides), as is a
# block output that the child drives whole. Ports left unused go last.
foreach child $::env(GSL_CUT) {
  if { [llength [tee -q -s result.string select -list $::env(DESIGN_NAME)/c:$child]] != 1 } {
    error "no instance $child in $::env(DESIGN_NAME)"
  }
  expose -evert -sep _ $::env(DESIGN_NAME)/c:$child
}
foreach port [concat $::env(GSL_CUT_FEEDS) $::env(GSL_CUT_DRIVES)] {
  if { [llength [tee -q -s result.string select -list $::env(DESIGN_NAME)/o:$port]] != 1 } {
    error "no output $port in $::env(DESIGN_NAME)"
  }
  delete -port $::env(DESIGN_NAME)/o:$port
}
opt_clean -purge
rmports $::env(DESIGN_NAME)
hierarchy -check -top $::env(DESIGN_NAME)

# FEEDTHROUGHS
# A child's wide ports can be gathered and scattered by wires alone (the
# lanes of u_row0 and u_row1), so some outputs of the block pass inputs
# straight on. Such an output is removed, because the level above wires its
# source to its loads, and an input left unused goes with it.
set netlist [file join $::env(OBJECTS_DIR) cut.json]
write_json $netlist
set passed [exec python3 -c {
import json, sys
ports = json.load(open(sys.argv[1]))["modules"][sys.argv[2]]["ports"]
inputs = {bit for port in ports.values() if port["direction"] == "input" for bit in port["bits"]}
print(" ".join(name for name, port in ports.items()
               if port["direction"] == "output" and all(bit in inputs for bit in port["bits"])))
} $netlist $::env(DESIGN_NAME)]
foreach port $passed {
  delete -port $::env(DESIGN_NAME)/o:$port
}
opt_clean -purge
rmports $::env(DESIGN_NAME)
hierarchy -check -top $::env(DESIGN_NAME)
