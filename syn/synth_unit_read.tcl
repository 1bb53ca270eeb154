# Arguments: output folder, unit module, file list, then parameters of the
# unit as NAME=VALUE. Environment: CBTM_LIBS.
set out [lindex $argv 0]
set module [lindex $argv 1]
set filelist [lindex $argv 2]
set overrides {}
foreach override [lrange $argv 3 end] {
  lappend overrides -G $override
}
set libs $::env(CBTM_LIBS)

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
# An interface port of the unit becomes a set of flat ports.
foreach lib $libs {
  yosys read_liberty -lib $lib
}
file mkdir $out
yosys read_slang -f $filelist syn/cbtm_macro_1r1w.sv syn/cbtm_macro_1rw.sv --top $module \
  -D SYNTHESIS --keep-hierarchy --allow-toplevel-iface-ports {*}$overrides

# RAM MACROS
# A unit without RAMs has no macro models, and syn/synth.tcl then reads none
source syn/ram_macros.tcl
map_ram_macros $out
yosys hierarchy -check -top $module

# The unit is one part, named as syn/synth.tcl expects
if {![regsub {^cbtm_} $module {} part]} {
  error "unit $module does not start with cbtm_"
}
file mkdir $out/parts
yosys write_rtlil $out/parts/${part}.il
set handle [open $out/parts.txt w]
puts $handle $part
close $handle
