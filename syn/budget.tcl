# Environment: GSL_BLOCKS (the blocks of make pnr by instance path,
# u_xfr_tx.u_row0), GSL_BUDGETS (output folder), GSL_PERIOD.

# PORT BUDGETS
# Every net that crosses a block boundary is split at a time t in the cycle.
# The driving block gets an output delay of period - t and every receiving
# block an input delay of t, so the two sides add up to one period. Each side
# gets a share of the slack S in proportion to its delay plus an allowance A
# for its layout, t = AT + S * (AT + A) / (AT + period - RT + 2 * A), with AT
# the latest arrival at the driver and RT the earliest required time at the
# loads outside the driving block. The allowance is needed because wires,
# clock skew and hold buffers cost a side about as much whether it has logic
# or not. Split by delay alone, a port that feeds a macro straight had about
# 60 ps, less than the hold buffers that the macro's 50 ps hold time needs.
# Along a path through several blocks the splits move apart by at least each
# block's own delay, so while the whole design meets the clock every block
# can meet its budgets.
# The ports of gsl_top keep the external 20%: a net from an input is split
# at 20% of the period, and a block driving an output gets at most 80%.
set period $::env(GSL_PERIOD)
set external [expr {0.2 * $period}]
set allowance [expr {0.08 * $period}]

# Blocks by netlist path. A unit inside a generate block (g_coh.u_coh) is
# laid out under its own name (u_coh).
set blocks {}
foreach block $::env(GSL_BLOCKS) {
  set parts [split $block .]
  set path [lindex $parts 0]
  foreach unit $::env(GSL_UNITS) {
    if { [lindex [split $unit .] end] == $path } {
      set path $unit
    }
  }
  set path [join [concat [list $path] [lrange $parts 1 end]] /]
  lappend blocks $path
  set layout_names($path) $block
}

# The block of a pin is the longest block path above it, "" for the glue
# logic of gsl_top and "port" for its ports.
proc block_of { name } {
  if { [string first / $name] < 0 } {
    return port
  }
  set found ""
  foreach block $::blocks {
    if { [string match $block/* $name] && [string length $block] > [string length $found] } {
      set found $block
    }
  }
  return $found
}

# Latest arrival and earliest required time of a pin, "" on no timed path
proc arrival { pin } {
  set time ""
  foreach rf {rise fall} {
    set value [get_property $pin arrival_max_$rf]
    if { $value > -1e29 && $value < 1e29 && ($time == "" || $value > $time) } {
      set time $value
    }
  }
  return $time
}

proc required { pin } {
  set time ""
  foreach rf {rise fall} {
    set slack [get_property $pin slack_max_$rf]
    set value [get_property $pin arrival_max_$rf]
    if { $slack < 1e29 && $value > -1e29 } {
      set value [expr {$value + $slack}]
      if { $time == "" || $value < $time } {
        set time $value
      }
    }
  }
  return $time
}

# Split of a net: driving block, receiving blocks, split time ("" on no
# timed path), and the slack left to the driving and the receiving side
proc split_net { driver net } {
  set name [get_full_name $driver]
  if { [info exists ::splits($name)] } {
    return $::splits($name)
  }
  set from [block_of $name]
  set loads {}
  set required ""
  set outputs 0
  foreach pin [sta::net_load_pins $net] {
    set to [block_of [get_full_name $pin]]
    dict set loads $to 1
    if { $to == "port" } {
      set outputs 1
    } elseif { $to != $from } {
      set time [required $pin]
      if { $time != "" && ($required == "" || $time < $required) } {
        set required $time
      }
    }
  }
  set at [arrival $driver]
  if { $from == "port" } {
    set at $::external
  }
  if { $at == "" || ($required == "" && !$outputs) } {
    set ::splits($name) [list $from [dict keys $loads] "" "" ""]
    return $::splits($name)
  }

  if { $required == "" } {
    set t [expr {$::period - $::external}]
  } elseif { $from == "port" } {
    set t $::external
  } else {
    set delay [expr {$at + $::period - $required + 2 * $::allowance}]
    set t [expr {$at + ($required - $at) * ($at + $::allowance) / $delay}]
    if { $outputs } {
      set t [expr {min($t, $::period - $::external)}]
    }
  }
  set t [expr {max(0, min($::period, $t))}]
  set driving [expr {$from == "port" ? "" : $t - $at}]
  set receiving [expr {$required == "" ? "" : $required - $t}]
  set ::splits($name) [list $from [dict keys $loads] [expr {round($t)}] $driving $receiving]
  return $::splits($name)
}

# Bus bits as ranges (data[0:31]), for the comments
proc ranges { ports } {
  set bits {}
  set names {}
  foreach port $ports {
    if { [regexp {^(.*)\[(\d+)\]$} $port -> base bit] } {
      dict lappend bits $base $bit
    } else {
      lappend names $port
    }
  }
  dict for {base list} $bits {
    set list [lsort -integer -unique $list]
    set first [lindex $list 0]
    set last $first
    foreach bit [concat [lrange $list 1 end] end] {
      if { $bit != "end" && $bit == $last + 1 } {
        set last $bit
        continue
      }
      lappend names [expr {$first == $last ? "$base\[$first\]" : "$base\[$first:$last\]"}]
      set first $bit
      set last $bit
    }
  }
  return [lsort $names]
}

proc comment { file text } {
  set line "#"
  foreach word $text {
    if { [string length "$line $word"] > 78 && $line != "#" } {
      puts $file $line
      set line "#  "
    }
    append line " $word"
  }
  puts $file $line
}

file mkdir $::env(GSL_BUDGETS)
set summary [open $::env(GSL_BUDGETS)/summary.txt w]
set negative [open $::env(GSL_BUDGETS)/negative.txt w]
puts $summary [format "%-24s %7s %6s %6s %7s %6s %6s %8s %8s %8s" block inputs min max outputs min max untimed passed negative]
puts $negative [format "%-24s %-24s %6s %8s %8s  %s" driver receiver split driving receiving net]
foreach block $blocks {
  # The block's own ports and those of its cut children, named as the
  # layout names them (u_row0_merge_img for merge_img of child u_row0). A
  # child's input taken straight from an input of the block is wired past
  # the block in the layout, so it is no port of the block.
  set pins {}
  foreach pin [get_pins $block/*] {
    lappend pins $pin [expr {[get_property $pin direction] == "input"}] 0
  }
  foreach child $blocks {
    if { [block_of $child] == $block } {
      foreach pin [get_pins $child/*] {
        lappend pins $pin [expr {[get_property $pin direction] == "output"}] 1
      }
    }
  }

  set groups {}
  set untimed {}
  set untimed_count 0
  set shares 0
  foreach {pin receives cut} $pins {
    set name [get_full_name $pin]
    set port [string map {/ _} [string range $name [string length $block/] end]]
    set net [get_nets -quiet -of_objects $pin]
    set driver [expr {[llength $net] == 1 ? [sta::net_driver_pins $net] : ""}]
    if { [llength $driver] != 1 } {
      dict lappend untimed "not connected" $port
      incr untimed_count
      continue
    }
    if { [get_full_name $driver] == "clk" } {
      continue
    }
    lassign [split_net $driver $net] from to t driving receiving
    if { !$receives && $from != $block } {
      if { $cut && ($from == "port" || ![string match $block/* $from]) } {
        continue
      }
      dict lappend untimed "driven outside the block, passed through it or left out by the cut" $port
      continue
    }
    if { $receives && ($from == $block || $block ni $to) } {
      dict lappend untimed "with no load in the block, passed through it, unused or left out by the cut" $port
      continue
    }
    if { $t == "" } {
      dict lappend untimed "on no timed path" $port
      incr untimed_count
      continue
    }
    if { $receives } {
      dict lappend groups "input $t" $port
      set share $receiving
    } else {
      dict lappend groups "output [expr {$period - $t}]" $port
      set share $driving
    }
    if { $share != "" && $share < 0 } {
      incr shares
    }
  }
  if { [dict size $groups] == 0 } {
    error "no port budget for block $block"
  }

  # FRAGMENT
  set file [open $::env(GSL_BUDGETS)/$layout_names($block).sdc w]
  set range [dict create input {} output {}]
  dict for {key ports} $groups {
    lassign $key direction delay
    puts $file "set_${direction}_delay -max $delay -clock clk -reference_pin \$reference \[get_ports {[join $ports]}\]"
    dict set range $direction [concat [dict get $range $direction] [lrepeat [llength $ports] $delay]]
  }
  set count 0
  dict for {reason ports} $untimed {
    puts $file ""
    comment $file "Keep 20% of the period, [llength $ports] [expr {[llength $ports] == 1 ? "port" : "ports"}] $reason:"
    comment $file [ranges $ports]
    incr count [llength $ports]
  }
  set passed [expr {$count - $untimed_count}]
  close $file

  # SUMMARY
  set line [format "%-24s" $layout_names($block)]
  foreach direction {input output} {
    set delays [lsort -real [dict get $range $direction]]
    set low [expr {[llength $delays] ? [lindex $delays 0] : "-"}]
    set high [expr {[llength $delays] ? [lindex $delays end] : "-"}]
    append line [format " %7d %6s %6s" [llength $delays] $low $high]
  }
  puts $summary [format "%s %8d %8d %8d" $line $untimed_count $passed $shares]
}
close $summary

# NEGATIVE SHARES
# Boundaries where a side is left with negative slack, worst net of each
proc display { block } {
  switch -- $block {
    "" { return glue }
    port { return ports }
    default { return $::layout_names($block) }
  }
}

set worst {}
foreach name [array names splits] {
  lassign $splits($name) from to t driving receiving
  if { $t == "" || !(($driving != "" && $driving < 0) || ($receiving != "" && $receiving < 0)) } {
    continue
  }
  set names {}
  foreach item $to {
    if { $item != $from } {
      lappend names [display $item]
    }
  }
  set from [display $from]
  set least [expr {min($driving == "" ? 1e9 : $driving, $receiving == "" ? 1e9 : $receiving)}]
  dict lappend worst [list $from [join [lsort $names] ,]] [list $least $t $driving $receiving $name]
}
dict for {pair nets} $worst {
  lassign $pair from to
  lassign [lindex [lsort -real -index 0 $nets] 0] least t driving receiving name
  puts $negative [format "%-24s %-24s %6d %8s %8s  %s (%d nets)" $from $to $t \
    [expr {$driving == "" ? "-" : round($driving)}] [expr {$receiving == "" ? "-" : round($receiving)}] \
    $name [llength $nets]]
}
close $negative
