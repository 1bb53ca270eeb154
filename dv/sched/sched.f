rtl/cbtm_pkg.sv
rtl/if/cbtm_sched_entry_if.sv
rtl/if/cbtm_time_if.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_sched_heap.sv
rtl/cbtm_sched.sv
rtl/chk/cbtm_handshake_checker.sv
rtl/chk/cbtm_sched_checker.sv
rtl/chk/cbtm_sched_heap_checker.sv
rtl/chk/cbtm_sched_bind.sv
dv/sched/cbtm_sched_tb.sv
