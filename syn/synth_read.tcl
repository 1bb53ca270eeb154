# Arguments: output folder. Environment: CBTM_LIBS, CBTM_FILELIST.
set out [lindex $argv 0]
set libs $::env(CBTM_LIBS)
set filelist $::env(CBTM_FILELIST)
set top cbtm_top

proc read_lines {path} {
  set handle [open $path]
  set text [string trim [read $handle]]
  close $handle
  if {$text eq ""} {
    return {}
  }
  return [split $text "\n"]
}

# READ
foreach lib $libs {
  yosys read_liberty -lib $lib
}
yosys read_slang -f $filelist syn/cbtm_macro_1r1w.sv syn/cbtm_macro_1rw.sv \
  --top $top -D SYNTHESIS --keep-hierarchy

# RAM MACROS
source syn/ram_macros.tcl
if {[map_ram_macros $out] == 0} {
  error "no RAM macro instances found"
}

# UNITS
# Every instance in the top level is a unit, named after its instance
# (u_calc_activate becomes cbtm_calc_activate).
yosys hierarchy -check -top $top
yosys tee -q -o $out/modules.txt ls
set units {}
set heaps {}
foreach line [read_lines $out/modules.txt] {
  set module [string trim $line]
  if {[regexp {^[^$]+\$cbtm_top\.u_(\w+)$} $module -> unit]} {
    yosys rename $module cbtm_${unit}
    yosys chtype -map $module cbtm_${unit} $top
    lappend units $unit
  } elseif {[regexp {^cbtm_sched_heap\$cbtm_top\.u_sched\.g_class\[(\d+)\]\.u_heap$} \
      $module -> class]} {
    lappend heaps [list $module $class]
  } elseif {$module eq {cbtm_wheel$cbtm_top.u_group.u_timer.u_wheel}} {
    set timer_wheel $module
  } elseif {[regexp {^cbtm_group_(admit|return|park|commit)\$cbtm_top\.u_group\.u_\w+$} \
      $module -> block]} {
    lappend group_blocks [list $module $block]
  }
}
if {[llength $units] == 0} {
  error "no units found below $top"
}
if {[llength $heaps] == 0} {
  error "no class heaps found in the scheduler"
}
if {![info exists timer_wheel]} {
  error "no timer wheel found in the group limiter"
}
if {![info exists group_blocks] || [llength $group_blocks] != 4} {
  error "the group limiter must hold an admission, return, park and commit block"
}

# SUB-BLOCKS
# The class heaps, the group timer wheel and the admission, return, park and
# commit blocks of the group limiter are parts of their own, because a unit
# above 60,000 cells is laid out as these blocks and its remainder.
# Flattened, the full-size scheduler would also be one netlist of about
# 750,000 gates, too large for abc in a practical time.
set parts $units
foreach heap $heaps {
  lassign $heap module class
  yosys rename $module cbtm_sched_heap${class}
  yosys chtype -map $module cbtm_sched_heap${class} cbtm_sched
  lappend parts sched_heap${class}
}
yosys rename $timer_wheel cbtm_group_timer_wheel
yosys chtype -map $timer_wheel cbtm_group_timer_wheel
lappend parts group_timer_wheel
foreach group_block $group_blocks {
  lassign $group_block module block
  yosys rename $module cbtm_group_${block}
  yosys chtype -map $module cbtm_group_${block} cbtm_group
  lappend parts group_${block}
}
yosys hierarchy -check -top $top
puts "parts: $parts"

# PARTS
# Each part is written with the parts below it as black boxes, and is
# synthesized by its own process.
file mkdir $out/parts
set part_modules {}
foreach part $parts {
  lappend part_modules cbtm_${part}
}
foreach module [concat $top $part_modules] {
  yosys design -push-copy
  yosys hierarchy -top $module
  yosys tee -q -o $out/parts/modules.txt ls
  foreach line [read_lines $out/parts/modules.txt] {
    set below [string trim $line]
    if {$below ne $module && [lsearch -exact $part_modules $below] >= 0} {
      yosys blackbox $below
    }
  }

  # Drop what only the black boxes used
  yosys hierarchy -top $module
  regsub {^cbtm_} $module {} name
  yosys write_rtlil $out/parts/${name}.il
  yosys design -pop
}
file delete $out/parts/modules.txt

set handle [open $out/parts.txt w]
puts $handle [join [concat top $parts] "\n"]
close $handle
