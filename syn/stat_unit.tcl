# Flop bits of one unit at RTL level, with the RAM wrappers kept as memories.
set filelist [lindex $argv 0]
set top [lindex $argv 1]
set report [lindex $argv 2]

yosys read_slang --no-synthesis-define -f $filelist --top $top --allow-toplevel-iface-ports \
  --keep-hierarchy
yosys hierarchy -check -top $top
yosys proc
yosys opt -full
yosys memory -nomap

# Arrays outside the RAM wrappers are flops in the design
yosys memory_map * {*cbtm_ram_*} %d
yosys flatten
yosys opt -full
yosys tee -q -o $report stat -width

# Flop cells are listed by kind and width, for example "$sdffe_52"
set flops 0
set memories 0
set channel [open $report r]
while {[gets $channel line] >= 0} {
  if {[regexp {^\s*([0-9]+)\s+\$[a-z]*dff[a-z]*_([0-9]+)$} $line -> count width]} {
    incr flops [expr {$count * $width}]
  } elseif {[regexp {^\s*([0-9]+)\s+\$mem_v2} $line -> count]} {
    incr memories $count
  }
}
close $channel
if {$flops == 0} {
  error "stat: no flops found in $report"
}
yosys log "stat: $top flop bits $flops RAM wrapper memories $memories"
