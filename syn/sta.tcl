# Environment: CBTM_SYNTH_DIR, the synthesis folder, and CBTM_LIBS, the standard cell Liberty files.
set out $::env(CBTM_SYNTH_DIR)
set libs $::env(CBTM_LIBS)
set top cbtm_top
set worst_count 20

# Section markers must stay in order with the reports written by OpenSTA
fconfigure stdout -buffering line

proc fail {message} {
  puts "sta.tcl: $message"
  exit 1
}

proc ps {value} {
  return [format %.1f $value]
}

# Unit that owns a pin, or "top" for ports and logic of the top level. A unit
# flattened into the top level is still found by its instance prefix.
proc owner {name} {
  if {[regexp {^u_(\w+?)[/.]} $name -> unit]} {
    return $unit
  }
  return top
}

# LIBRARIES AND NETLIST
# The ASAP7 libraries put timing groups on some output pins, which is harmless
suppress_msg 1212
foreach lib $libs {
  read_liberty $lib
}
read_liberty $out/cbtm_macros.lib
read_verilog $out/$top.v
link_design $top
read_sdc syn/cbtm.sdc

# ENDPOINTS PER UNIT
# Register data pins include the RAM macro inputs, which carry setup checks.
if {[llength [get_cells -hierarchical -filter "ref_name =~ cbtm_macro_*"]] == 0} {
  fail "no RAM macros in the netlist"
}
set endpoints [all_registers -data_pins]
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units [owner "[get_full_name $cell]/"]
  }
}
foreach pin $endpoints {
  set unit [owner [get_full_name $pin]]
  if {$unit ne "top" && [lsearch -exact $units $unit] < 0} {
    lappend units $unit
  }
  lappend unit_endpoints($unit) $pin
}
set unit_endpoints(outputs) [all_outputs]

foreach unit $units {
  if {![info exists unit_endpoints($unit)]} {
    fail "no endpoints found in unit $unit"
  }
}
set groups [lsort $units]
if {[info exists unit_endpoints(top)]} {
  lappend groups top
}
lappend groups outputs

# CHECKS
puts "==== CHECK SETUP"
check_setup -verbose

puts "==== TNS AND WNS"
report_tns -max
report_wns -max
report_worst_slack -max

# WORST PATHS PER UNIT
set summary {}
foreach group $groups {
  set paths [find_timing_paths -path_delay max -to $unit_endpoints($group) \
    -group_path_count $worst_count -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    fail "no timed path ends in $group"
  }

  # Path objects are freed by the next report, so read them first
  set worst [lindex $paths 0]
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  set cells [expr {([llength [get_property $worst points]] - 1) / 2}]

  puts "==== WORST ENDPOINTS $group"
  report_checks -path_delay max -to $unit_endpoints($group) \
    -group_path_count $worst_count -endpoint_path_count 1 -format end

  puts "==== WORST PATH $group"
  report_checks -path_delay max -to $unit_endpoints($group) -fields {fanout} -digits 1

  # Violating endpoints and their total slack
  set violations 0
  set total 0.0
  foreach pin $unit_endpoints($group) {
    set pin_slack [get_property $pin slack_max]
    if {$pin_slack < 0} {
      incr violations
      set total [expr {$total + $pin_slack}]
    }
  }

  lappend summary [list $group $slack $violations $total \
    [llength $unit_endpoints($group)] $cells [owner $start] $start $end]
}

# SUMMARY
set handle [open $out/unit_slack.txt w]
foreach row $summary {
  lassign $row group slack violations total
  puts $handle "$group [ps $slack] $violations [ps $total]"
}
close $handle

# LAYOUT BLOCKS
# A part below a unit (a class heap, the group timer wheel) is laid out on its
# own when its unit is too large for one layout run, and that run sees only
# the port delays of the SDC. Its boundary slack is taken here from the
# stitched netlist. A load pin on a net that crosses the boundary carries the
# worst slack of the paths through it, and every such path crosses.
proc leaf_loads {nets visited} {
  set loads {}
  while {[llength $nets] > 0} {
    set net [lindex $nets 0]
    set nets [lrange $nets 1 end]
    set name [get_full_name $net]
    if {[dict exists $visited $name]} {
      continue
    }
    dict set visited $name 1
    foreach pin [get_pins -of_objects $net] {
      if {![get_property $pin is_hierarchical]} {
        if {[get_property $pin direction] eq "input"} {
          lappend loads $pin
        }
        continue
      }
      foreach next [concat [get_nets -quiet -of_objects $pin] \
          [get_nets -quiet [get_full_name $pin]]] {
        lappend nets $next
      }
    }
  }
  return $loads
}

set handle [open $out/parts.txt]
set parts [split [string trim [read $handle]] "\n"]
close $handle
set blocks {}
foreach part $parts {
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name == cbtm_$part"] {
    if {[string first / [get_full_name $cell]] >= 0} {
      lappend blocks [list $part $cell]
    }
  }
}
if {[llength $blocks] == 0} {
  fail "no layout block below a unit"
}

set boundary {}
set worst_in {INF {}}
set worst_out {INF {}}
foreach block $blocks {
  lassign $block part cell
  set name [get_full_name $cell]
  set row [list $part $name]
  foreach direction {input output} {
    set worst INF
    set worst_pin {}
    foreach pin [get_pins -of_objects $cell -filter "direction == $direction"] {
      # The clock pin is left out, because a register pin past it carries
      # the slack of the paths that start at the register.
      if {[get_full_name $pin] eq "$name/clk"} {
        continue
      }
      set inner [get_nets -quiet [get_full_name $pin]]
      set outer [get_nets -quiet -of_objects $pin]
      if {$direction eq "input"} {
        set loads [leaf_loads $inner [dict create [get_full_name $outer] 1]]
      } else {
        set loads [leaf_loads $outer [dict create [get_full_name $inner] 1]]
      }
      foreach load $loads {
        set slack [get_property $load slack_max]
        if {$slack < $worst} {
          set worst $slack
          set worst_pin $load
        }
      }
    }
    if {$worst_pin eq {}} {
      fail "no timed path through the ${direction}s of $name"
    }
    lappend row $worst [get_full_name $worst_pin]
    if {$direction eq "input" && $worst < [lindex $worst_in 0]} {
      set worst_in [list $worst $worst_pin]
    }
    if {$direction eq "output" && $worst < [lindex $worst_out 0]} {
      set worst_out [list $worst $worst_pin]
    }
  }
  lappend boundary $row
}

# SLACK PER LAYOUT BLOCK
# An endpoint inside a sub-block counts for that block, and every other
# endpoint of a unit with sub-blocks for the unit's remainder.
set prefixes {}
foreach block $blocks {
  lassign $block part cell
  lappend prefixes [list block $part "[get_full_name $cell]/"]
  set block_unit([owner "[get_full_name $cell]/"]) 1
}
set block_slack {}
foreach unit [array names block_unit] {
  foreach pin $unit_endpoints($unit) {
    set name [get_full_name $pin]
    set key [list remainder $unit]
    foreach prefix $prefixes {
      lassign $prefix kind part start
      if {[string first $start $name] == 0} {
        set key [list block $part]
        break
      }
    }
    set pin_slack [get_property $pin slack_max]
    if {![dict exists $block_slack $key]} {
      dict set block_slack $key [list INF 0 0]
    }
    lassign [dict get $block_slack $key] worst violations count
    if {$pin_slack < $worst} {
      set worst $pin_slack
    }
    if {$pin_slack < 0} {
      incr violations
    }
    dict set block_slack $key [list $worst $violations [incr count]]
  }
}
foreach prefix $prefixes {
  lassign $prefix kind part
  if {![dict exists $block_slack [list block $part]]} {
    fail "no endpoints found in block $part"
  }
}
set handle [open $out/block_slack.txt w]
dict for {key row} $block_slack {
  lassign $row worst violations count
  puts $handle "[join $key] [ps $worst] $violations $count"
}
close $handle

puts "==== BLOCK BOUNDARIES"
puts "==== WORST PATH INTO A BLOCK"
report_checks -path_delay max -through [lindex $worst_in 1] -fields {fanout} -digits 1
puts "==== WORST PATH OUT OF A BLOCK"
report_checks -path_delay max -through [lindex $worst_out 1] -fields {fanout} -digits 1

puts "==== SUMMARY"
puts "clock period 3125 ps, slow corner, ideal clock, no wire load"
puts [format "%-14s %10s %8s %12s %9s %6s  %-14s %s" \
  unit slack_ps failing tns_ps endpoints cells from "startpoint -> endpoint"]
foreach row $summary {
  lassign $row group slack violations total count cells from start end
  puts [format "%-14s %10s %8d %12s %9d %6d  %-14s %s -> %s" \
    $group [ps $slack] $violations [ps $total] $count $cells $from $start $end]
}

puts "==== BLOCK SUMMARY"
puts "worst slack of the paths that cross a layout block boundary, at the first load pin past it"
puts [format "%-18s %-34s %10s %10s  %s" block instance in_ps out_ps "load pin in; load pin out"]
foreach row $boundary {
  lassign $row part name in_slack in_pin out_slack out_pin
  puts [format "%-18s %-34s %10s %10s  %s; %s" $part $name [ps $in_slack] [ps $out_slack] \
    $in_pin $out_pin]
}
puts "==== LAYOUT BLOCK SLACK"
puts "worst slack of the endpoints inside each sub-block and each remainder"
puts [format "%-10s %-18s %10s %8s %9s" kind block slack_ps failing endpoints]
dict for {key row} $block_slack {
  lassign $key kind name
  lassign $row worst violations count
  puts [format "%-10s %-18s %10s %8d %9d" $kind $name [ps $worst] $violations $count]
}
puts "==== END"
