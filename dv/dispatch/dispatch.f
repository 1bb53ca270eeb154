rtl/cbtm_pkg.sv
rtl/cbtm_run_pkg.sv
rtl/if/cbtm_axis_if.sv
rtl/if/cbtm_cfg_if.sv
rtl/if/cbtm_time_if.sv
rtl/if/cbtm_pop_if.sv
rtl/if/cbtm_feedback_if.sv
rtl/if/cbtm_entry_if.sv
rtl/if/cbtm_sched_entry_if.sv
rtl/if/cbtm_return_if.sv
rtl/if/cbtm_count_if.sv
rtl/if/cbtm_calc_if.sv
rtl/if/cbtm_group_if.sv
rtl/if/cbtm_wire_if.sv
rtl/if/cbtm_seed_if.sv
rtl/if/cbtm_run_if.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_fifo.sv
rtl/cbtm_fifo_ram.sv
rtl/cbtm_skid.sv
rtl/cbtm_wire.sv
rtl/cbtm_group.sv
rtl/cbtm_group_mult.sv
rtl/cbtm_group_charge.sv
rtl/cbtm_group_project.sv
rtl/cbtm_group_park.sv
rtl/cbtm_group_timer.sv
rtl/cbtm_group_commit.sv
rtl/cbtm_group_admit.sv
rtl/cbtm_first_set.sv
rtl/cbtm_group_return.sv
rtl/cbtm_group_insert.sv
rtl/cbtm_group_scrub.sv
rtl/cbtm_wheel.sv
rtl/cbtm_wheel_scan.sv
rtl/cbtm_wheel_list_fifo.sv
rtl/cbtm_wheel_drain.sv
rtl/cbtm_wheel_coarse.sv
rtl/cbtm_calc_mult.sv
rtl/cbtm_run_chain.sv
rtl/cbtm_run_rank.sv
rtl/cbtm_run_ring.sv
rtl/cbtm_run_keys.sv
rtl/cbtm_run_slot.sv
rtl/cbtm_run_start.sv
rtl/cbtm_run_reads.sv
rtl/cbtm_run_slots.sv
rtl/cbtm_dispatch_lane.sv
rtl/cbtm_dispatch.sv
rtl/cbtm_dispatch_stamp.sv
rtl/cbtm_dispatch_command.sv
rtl/cbtm_dispatch_feedback.sv
dv/dispatch/cbtm_dispatch_tb.sv
