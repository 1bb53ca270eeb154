[tasks]
bmc
enabled

[options]
mode bmc
depth 16
timeout 900

[engines]
abc bmc3

[script]
bmc: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_formal cbtm_pkg.sv cbtm_entry_if.sv cbtm_return_if.sv cbtm_calc_if.sv cbtm_sched_entry_if.sv cbtm_group_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_commit.sv cbtm_group_scrub.sv cbtm_group_insert.sv cbtm_group_admit.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group.sv cbtm_group_formal.sv
enabled: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_formal -G ENABLED=1 cbtm_pkg.sv cbtm_entry_if.sv cbtm_return_if.sv cbtm_calc_if.sv cbtm_sched_entry_if.sv cbtm_group_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_commit.sv cbtm_group_scrub.sv cbtm_group_insert.sv cbtm_group_admit.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group.sv cbtm_group_formal.sv
cutpoint w:u_dut.u_timer.timer_in.ready w:u_dut.u_timer.timer_out.valid w:u_dut.u_timer.timer_out.data
prep -top cbtm_group_formal

[files]
rtl/cbtm_pkg.sv
rtl/if/cbtm_entry_if.sv
rtl/if/cbtm_return_if.sv
rtl/if/cbtm_calc_if.sv
rtl/if/cbtm_sched_entry_if.sv
rtl/if/cbtm_group_if.sv
rtl/if/cbtm_cfg_if.sv
rtl/if/cbtm_time_if.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_fifo.sv
rtl/cbtm_fifo_ram.sv
rtl/cbtm_skid.sv
rtl/cbtm_first_set.sv
rtl/cbtm_group_mult.sv
rtl/cbtm_group_charge.sv
rtl/cbtm_group_project.sv
rtl/cbtm_group_park.sv
rtl/cbtm_group_commit.sv
rtl/cbtm_group_scrub.sv
rtl/cbtm_group_insert.sv
rtl/cbtm_group_admit.sv
rtl/cbtm_group_return.sv
rtl/cbtm_wheel_scan.sv
rtl/cbtm_wheel_coarse.sv
rtl/cbtm_wheel_list_fifo.sv
rtl/cbtm_wheel_drain.sv
rtl/cbtm_wheel.sv
rtl/cbtm_group_timer.sv
rtl/cbtm_group.sv
syn/formal/cbtm_group_formal.sv
