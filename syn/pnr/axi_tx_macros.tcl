# STAGING ROW MACROS
# The nine macros of the staging rows stand in three columns of three: one
# against each side edge and one in the core. Each macro has its 512 data pins
# on one side on every M4 track, so the edge columns face the core and the
# middle column faces the wider channel on its west. The columns are centred
# vertically, so the pins of the unit are placed on the top and bottom edges
# and the ends of the side edges, where no macro stands between them and the
# core (see the pin exclusions in config.mk).
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
if { [llength $macros] != 9 } {
  error "expected 9 staging row macros, found [llength $macros]"
}
set macros [lsort -command {apply {{a b} {
  string compare -nocase [$a getName] [$b getName]
}}} $macros]

set master [[lindex $macros 0] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# COLUMNS
set west [expr {$core_left + $halo_x}]
set east [expr {$core_right - $halo_x - $width}]
set free [expr {$east - $west - 2 * $width}]
set middle [expr {$west + $width + 2.0 * $free / 3}]
set step [expr {$height + 2 * $halo_y}]
set bottom [expr {($core_bottom + $core_top) / 2 - (3 * $height + 4 * $halo_y) / 2}]

set index 0
foreach {x orientation} [list $west MY $middle R0 $east R0] {
  for {set row 0} {$row < 3} {incr row} {
    set inst [lindex $macros $index]
    place_macro -macro_name [$inst getName] \
      -location [list $x [expr {$bottom + $row * $step}]] -orientation $orientation
    incr index
  }
}

foreach inst $macros {
  set box [$inst getBBox]
  puts [format "macro %s %s %.3f %.3f %.3f %.3f" [$inst getName] [$inst getOrient] \
    [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
}
