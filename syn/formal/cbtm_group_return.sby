[tasks]
lists
proj
pass
pass_events
charges

[options]
mode bmc
lists: depth 18
proj: depth 14
pass: depth 19
pass_events: depth 17
charges: depth 11
timeout 900

[engines]
abc bmc3

[script]
lists: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_return_formal -G CHECK=1 cbtm_pkg.sv cbtm_entry_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group_return_formal.sv
proj: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_return_formal -G CHECK=2 cbtm_pkg.sv cbtm_entry_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group_return_formal.sv
charges: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_return_formal -G CHECK=8 cbtm_pkg.sv cbtm_entry_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group_return_formal.sv
pass: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_return_formal -G CHECK=4 -G EVENTS=0 -G PORT_GAP=0 -G TIMER_BOUND=0 cbtm_pkg.sv cbtm_entry_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group_return_formal.sv
pass_events: read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_FORMAL_GROUP --top cbtm_group_return_formal -G CHECK=4 -G PORT_GAP=0 -G TIMER_BOUND=0 cbtm_pkg.sv cbtm_entry_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_skid.sv cbtm_first_set.sv cbtm_group_mult.sv cbtm_group_charge.sv cbtm_group_project.sv cbtm_group_park.sv cbtm_group_return.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv cbtm_wheel.sv cbtm_group_timer.sv cbtm_group_return_formal.sv
cutpoint w:u_timer.timer_in.ready w:u_timer.timer_out.valid w:u_timer.timer_out.data
prep -top cbtm_group_return_formal

[files]
rtl/cbtm_pkg.sv
rtl/if/cbtm_entry_if.sv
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
rtl/cbtm_group_return.sv
rtl/cbtm_wheel_scan.sv
rtl/cbtm_wheel_coarse.sv
rtl/cbtm_wheel_list_fifo.sv
rtl/cbtm_wheel_drain.sv
rtl/cbtm_wheel.sv
rtl/cbtm_group_timer.sv
syn/formal/cbtm_group_return_formal.sv
