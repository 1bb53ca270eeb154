`verilator_config
// Package constants are shared by every unit, so each importer reports the
// ones it does not use.
lint_off -rule UNUSEDPARAM -file "*/cbtm_pkg.sv"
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
// Run signals of the pop port, until the run slots use them
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_pop_if.sv"
// The ring as built follows one link per read. The run number, the valid
// bits and the second link of a read response are for its rework.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_ring.sv" -match "*'read_rsp'*"
// Run seed writes of the queue state table, until dispatch reads it
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_seed_if.sv"
// Run status signals for the group limiter, until it reads them
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_if.sv" -match "*'group'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_if.sv" -match "*'cls'*"
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_run_if.sv" -match "*'charge'*"
// A bounce's E_g on the return stream is not read, because the group
// limiter arms its timers from its own state. Dispatch still drives it.
lint_off -rule UNUSEDSIGNAL -file "*/cbtm_return_if.sv" -match "*'data'[47:0]*"
