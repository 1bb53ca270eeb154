rtl/chk/cbtm_handshake_checker.sv
rtl/chk/cbtm_fifo_checker.sv
rtl/chk/cbtm_fifo_ram_checker.sv
rtl/chk/cbtm_prim_bind.sv
rtl/chk/cbtm_wheel_checker.sv
rtl/chk/cbtm_wheel_bind.sv
rtl/chk/cbtm_desc_store_shadow.sv
rtl/chk/cbtm_desc_store_checker.sv
rtl/chk/cbtm_desc_store_bind.sv
rtl/chk/cbtm_sched_checker.sv
rtl/chk/cbtm_sched_heap_checker.sv
rtl/chk/cbtm_sched_bind.sv
rtl/chk/cbtm_calc_checker.sv
rtl/chk/cbtm_calc_bind.sv
rtl/chk/cbtm_regs_checker.sv
rtl/chk/cbtm_regs_bind.sv
rtl/chk/cbtm_dispatch_checker.sv
rtl/chk/cbtm_dispatch_bind.sv
rtl/chk/cbtm_group_checker.sv
rtl/chk/cbtm_group_admit_checker.sv
rtl/chk/cbtm_group_bind.sv
rtl/chk/cbtm_wire_checker.sv
rtl/chk/cbtm_wire_bind.sv
rtl/chk/cbtm_qstate_checker.sv
rtl/chk/cbtm_qstate_bind.sv
rtl/chk/cbtm_location_checker.sv
rtl/chk/cbtm_top_bind.sv
rtl/chk/cbtm_run_chain_checker.sv
rtl/chk/cbtm_run_chain_bind.sv
rtl/chk/cbtm_run_rank_checker.sv
rtl/chk/cbtm_run_rank_bind.sv
rtl/chk/cbtm_run_ring_checker.sv
rtl/chk/cbtm_run_ring_bind.sv
rtl/chk/cbtm_run_slots_checker.sv
rtl/chk/cbtm_run_slots_bind.sv
