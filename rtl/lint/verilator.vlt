`verilator_config
// Package constants are shared by every unit, so each importer reports the
// ones it does not use.
lint_off -rule UNUSEDPARAM -file "*/cbtm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cbtm_run_pkg.sv"
// "queue" is the plain name of a field. Verilator renames the generated C++
// symbol by itself, so the warning has no effect on the model.
lint_off -rule SYMRSVDWORD
// The register block ignores AXI4-Lite protection, so nothing reads awprot or arprot.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_axil_if.sv" -match "*prot*"
// The queue state table charges a departed packet through its carried products, and the feedback generation is read only by the checker.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_qstate.sv" -match "*'fb_head'*"
// The enqueue and reject streams carry no TUSER. The shared stream interface
// declares it for the dispatch stream.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_axis_if.sv" -match "*tuser*"
// Run signals that only the run slots read, unused while the shipped builds
// keep the slot count at zero
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_seed_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_dispatch.sv" -match "*'lane_1_times'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_dispatch.sv" -match "*'depart_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_dispatch.sv" -match "*'handback_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_dispatch.sv" -match "*'out_ring'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_dispatch.sv" -match "*'pick_rsp_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_dispatch.sv" -match "*'start_*'*"
// The shipped builds elaborate the run slots with no slot, so most of their
// inputs are unused there. With slots, the unit also leaves the chain state,
// the ring's head index, popped flag and second entry (no rewinds yet) and
// the top bits of the ranked due offset unread, and some signals are read
// only by its checker.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_slots.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_slot.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_start.sv" -match "*'seed_*'*"
// With no slot there is no ring RAM to write
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_reads.sv" -match "*'store_accept'*"
// Run status signals for the group limiter, until it reads them
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_if.sv" -match "*'group'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_if.sv" -match "*'cls'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_if.sv" -match "*'charge'*"
// A bounce's E_g on the return stream is not read, because the group
// limiter arms its timers from its own state. Dispatch still drives it.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_return_if.sv" -match "*'data'[47:0]*"
