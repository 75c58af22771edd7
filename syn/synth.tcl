yosys -import

# Environment: GSL_SRC, GSL_COHERENT, GSL_LAYOUT, GSL_UNIT (an instance in
# gsl_top, "top" for the glue logic with every unit as a box, or "list" to
# write the unit instances and the blocks of make pnr only), GSL_LIBS,
# GSL_SEQ_LIB, GSL_MACRO_LIBS, GSL_PERIOD, GSL_OUT.
set unit $::env(GSL_UNIT)
set out $::env(GSL_OUT)

# READ
foreach lib [concat $::env(GSL_LIBS) $::env(GSL_MACRO_LIBS)] {
  read_liberty -lib $lib
}
read_slang --keep-hierarchy -D GSL_RAM_MACROS -I rtl \
  -G COHERENT=$::env(GSL_COHERENT) -G LAYOUT=$::env(GSL_LAYOUT) \
  --top gsl_top {*}$::env(GSL_SRC)
hierarchy -top gsl_top

# UNITS
# Every module instance in gsl_top is a unit. Units get their plain module
# names, since each is placed once.
set units {}
foreach cell [split [string trim [tee -q -s result.string select -list gsl_top/t:gsl_*]] "\n"] {
  set inst [lindex [split [string trim $cell] "/"] 1]
  set found [tee -q -s result.string select -list-mod "*\$gsl_top.$inst"]
  set module [lindex [split [string trim $found] "\n"] 0]
  if { $module == "" } {
    error "no module for unit instance $inst"
  }
  set name [lindex [split $module "\$"] 0]
  yosys rename $module $name
  chtype -map $module $name gsl_top
  set names($inst) $name
  lappend units $inst
}

# CUT CHILDREN
# The children that the layout config cuts out of a unit (gsl_cut_<unit>)
# stay modules of their own, so the whole-design timing sees their ports.
# Blocks go by their layout names, in which a unit inside a generate block
# (g_coh.u_coh) has its own name only.
set blocks {}
set modules {}
foreach inst $units {
  set block [lindex [split $inst .] end]
  lappend blocks $block
  set unit_of($block) $inst
  lappend modules "$block $inst $names($inst)"
}
set config [open syn/pnr/config.mk]
foreach line [split [read $config] "\n"] {
  if { ![regexp {^gsl_cut_(\S+) := (.*)$} $line -> parent children] } {
    continue
  }
  foreach child $children {
    set found [tee -q -s result.string select -list-mod "*\$gsl_top.$parent.$child"]
    set module [lindex [split [string trim $found] "\n"] 0]
    if { $module == "" } {
      error "no module for cut child $parent.$child"
    }
    set name [lindex [split $module "\$"] 0]
    # Two cut children of one module keep a module each
    if { [info exists taken($name)] } {
      set name ${name}_$child
    }
    set taken($name) 1
    yosys rename $module $name
    chtype -map $module $name
    setattr -mod -set keep_hierarchy 1 $name
    lappend blocks $parent.$child
    lappend modules "$parent.$child $unit_of([lindex [split $parent .] 0]) $name"
  }
}
close $config

if { $unit == "list" } {
  set file [open $out.units w]
  puts $file [join [lsort $units] "\n"]
  close $file
  set file [open $out.blocks w]
  puts $file [join [lsort $blocks] "\n"]
  close $file
  # Block, unit netlist and module of every block, for make pnr
  set file [open $out.modules w]
  puts $file [join [lsort $modules] "\n"]
  close $file
  exit 0
}

# SELECT THE UNIT
if { $unit == "top" } {
  foreach inst $units {
    blackbox $names($inst)
  }
  set top gsl_top
} else {
  set top $names($unit)
  hierarchy -top $top
}

# GENERIC SYNTHESIS
synth -top $top -flatten -noabc
opt -purge

# MAPPING
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $::env(GSL_LIBS) {
  lappend lib_args -liberty $lib
}
dfflibmap -liberty $::env(GSL_SEQ_LIB) {*}$dont_use
opt
yosys rename -wire
setundef -zero
# ABC also buffers its inputs (register outputs and ports, "buffer -p"), since
# nothing else buffers high-fanout nets before placement.
set constr [open $out.abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set script "+strash;&get,-n;&fraig,-x;&put;scorr;dc2;dretime;strash;&get,-n;&dch,-f;&nf,{D};&put;"
append script "buffer,-p;upsize,{D};dnsize,{D};stime,-p"
abc -D $::env(GSL_PERIOD) -script $script -constr $out.abc.constr {*}$lib_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# OUTPUT
set stat_args $lib_args
foreach lib $::env(GSL_MACRO_LIBS) {
  lappend stat_args -liberty $lib
}
tee -q -o $out.stat.json stat -json {*}$stat_args
tee -o $out.check.txt check
write_verilog -noattr -noexpr -nohex -nodec $out.v
