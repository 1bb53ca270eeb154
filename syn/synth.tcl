# Arguments: synthesis folder, part. Environment: CBTM_LIBS, the standard cell Liberty files.
set out [lindex $argv 0]
set part [lindex $argv 1]
set libs $::env(CBTM_LIBS)
set module cbtm_$part
set period_ps 3125
set dir $out/parts/$part

# abc hangs on some hosts when TMPDIR is long
set ::env(TMPDIR) /tmp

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
# The part comes with the cell libraries and macro models as boxes, so that
# check knows the pin directions of mapped cells.
file mkdir $dir
yosys read_rtlil $out/parts/${part}.il
yosys hierarchy -check -top $module
yosys flatten
yosys hierarchy -check -top $module

# FLOP ARRAYS
# Arrays outside the RAM wrappers are built from flops. They are listed with
# their size because the layout flow refuses any above 4,096 bits.
yosys memory -nomap
yosys select -write $dir/flop_array_cells.txt t:\$mem_v2
set arrays [open $dir/flop_arrays.txt w]
foreach path [read_lines $dir/flop_array_cells.txt] {
  lassign [split $path /] owner cell
  set words [rtlil::get_param -int $owner $cell SIZE]
  set width [rtlil::get_param -int $owner $cell WIDTH]
  puts $arrays [format "%-18s %8d %6d %8d  %s" $owner $words $width [expr {$words * $width}] \
    [rtlil::get_param -string $owner $cell MEMID]]
}
close $arrays

# GENERIC SYNTHESIS
yosys synth -top $module -noabc
yosys opt_clean -purge

# TECHNOLOGY MAPPING
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

set constr [open $dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

yosys dfflibmap {*}$lib_args {*}$dont_use
yosys opt -purge
yosys abc -D $period_ps -constr $dir/abc.constr {*}$lib_args {*}$dont_use
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys autoname t:DFF*
yosys opt_clean -purge

# CHECKS
# Every cell must be a library cell, a macro or a part below this one
yosys select -assert-none t:\$*
yosys check -assert

# RESULTS
# A unit synthesized alone without RAMs has no macro models
set macro_args {}
if {[file exists $out/cbtm_macros.lib]} {
  set macro_args [list -liberty $out/cbtm_macros.lib]
}
yosys tee -q -o $dir/stat.txt stat -top $module {*}$lib_args {*}$macro_args
yosys tee -q -o $dir/stat.json stat -json -top $module {*}$lib_args {*}$macro_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/parts/${part}.v
