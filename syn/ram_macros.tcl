# Every RAM wrapper instance becomes a cell named after its shape
# (cbtm_macro_1r1w_<depth>x<width>), and syn/gen_ram_lib.py writes a Liberty
# model for each shape into cbtm_macros.lib of the output folder. Returns
# the number of instances. read_lines must be defined by the caller.
proc map_ram_macros {out} {
  yosys select -write $out/macro_instances.txt t:cbtm_macro_1r1w t:cbtm_macro_1rw
  set instances [read_lines $out/macro_instances.txt]
  if {[llength $instances] == 0} {
    return 0
  }

  set shapes [open $out/ram_shapes.txt w]
  set renames {}
  foreach path $instances {
    lassign [split $path /] module cell
    if {[string match {*_1r1w$*} $module]} {
      set kind 1r1w
    } else {
      set kind 1rw
    }
    set depth [rtlil::get_param -int $module $cell DEPTH]
    set width [rtlil::get_param -int $module $cell WIDTH]
    puts $shapes "$kind $depth $width"
    lappend renames [list cbtm_macro_${kind}_${depth}x${width} $path]
  }
  close $shapes

  exec python3 syn/gen_ram_lib.py $out/ram_shapes.txt $out/cbtm_macros.lib \
    --cells $out/ram_cells.txt >@ stdout
  yosys read_liberty -lib $out/cbtm_macros.lib
  foreach rename $renames {
    lassign $rename type path
    yosys setparam -unset DEPTH -unset WIDTH -unset ADDR_W $path
    yosys chtype -set $type $path
  }
  return [llength $instances]
}
