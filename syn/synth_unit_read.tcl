# Arguments: output folder, unit module, file list. Environment: CBTM_LIBS.
set out [lindex $argv 0]
set module [lindex $argv 1]
set filelist [lindex $argv 2]
set libs $::env(CBTM_LIBS)

# READ
foreach lib $libs {
  yosys read_liberty -lib $lib
}
yosys read_slang -f $filelist --top $module -D SYNTHESIS --keep-hierarchy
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
