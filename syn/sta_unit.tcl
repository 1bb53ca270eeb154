# Environment: CBTM_SYNTH_DIR, the unit's synthesis folder, CBTM_UNIT, the
# unit module, and CBTM_LIBS, the standard cell Liberty files.
set out $::env(CBTM_SYNTH_DIR)
set libs $::env(CBTM_LIBS)
set top $::env(CBTM_UNIT)
set worst_count 10

fconfigure stdout -buffering line

proc fail {message} {
  puts "sta_unit.tcl: $message"
  exit 1
}

proc ps {value} {
  return [format %.1f $value]
}

# LIBRARIES AND NETLIST
suppress_msg 1212
foreach lib $libs {
  read_liberty $lib
}
if {[file exists $out/cbtm_macros.lib]} {
  read_liberty $out/cbtm_macros.lib
}
regsub {^cbtm_} $top {} part
read_verilog $out/parts/${part}.v
link_design $top
read_sdc syn/cbtm.sdc
read_sdc syn/cbtm_unit.sdc

# PATH GROUPS
# The unit's inputs stand for flops of its parent, so paths between
# registers and paths from the ports are reported apart.
set registers [all_registers -data_pins]
set clock_pins [all_registers -clock_pins]
if {[llength $registers] == 0} {
  fail "no registers in $top"
}
set groups {}
lappend groups [list reg_to_reg $clock_pins $registers]
lappend groups [list in_to_reg [all_inputs -no_clocks] $registers]
lappend groups [list to_out {} [all_outputs]]

puts "==== CHECK SETUP"
check_setup -verbose

puts "==== TNS AND WNS"
report_tns -max
report_wns -max
report_worst_slack -max

set summary {}
foreach group $groups {
  lassign $group name from to
  if {[llength $from] > 0} {
    set paths [find_timing_paths -path_delay max -from $from -to $to \
      -group_path_count $worst_count -endpoint_path_count 1 -sort_by_slack]
  } else {
    set paths [find_timing_paths -path_delay max -to $to \
      -group_path_count $worst_count -endpoint_path_count 1 -sort_by_slack]
  }
  # A unit whose only flops are its outputs has no path between registers
  puts "==== WORST PATH $name"
  if {[llength $paths] == 0} {
    puts "no path"
    continue
  }
  set worst [lindex $paths 0]
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  set cells [expr {([llength [get_property $worst points]] - 1) / 2}]

  if {[llength $from] > 0} {
    report_checks -path_delay max -from $from -to $to -fields {fanout} -digits 1
  } else {
    report_checks -path_delay max -to $to -fields {fanout} -digits 1
  }
  lappend summary [list $name $slack $cells $start $end]
}

if {[llength $summary] == 0} {
  fail "no timed path in $top"
}

# SUMMARY
puts "==== SUMMARY"
puts "unit $top, clock period 3125 ps, slow corner, ideal clock, no wire load"
puts [format "%-10s %10s %6s  %s" group slack_ps cells "startpoint -> endpoint"]
foreach row $summary {
  lassign $row name slack cells start end
  puts [format "%-10s %10s %6d  %s -> %s" $name [ps $slack] $cells $start $end]
}
puts "==== END"
