[tasks]
bmc

[options]
mode bmc
depth 20
timeout 900

[engines]
abc bmc3

[script]
read_slang -Wno-range-oob -U SYNTHESIS -D FORMAL -D CBTM_FORMAL --top cbtm_wheel_formal \
  cbtm_pkg.sv cbtm_entry_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv \
  cbtm_skid.sv cbtm_wheel_scan.sv cbtm_wheel_coarse.sv cbtm_wheel_list_fifo.sv cbtm_wheel_drain.sv \
  cbtm_wheel.sv cbtm_wheel_formal.sv
prep -top cbtm_wheel_formal

[files]
rtl/cbtm_pkg.sv
rtl/if/cbtm_entry_if.sv
rtl/if/cbtm_cfg_if.sv
rtl/if/cbtm_time_if.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_fifo.sv
rtl/cbtm_fifo_ram.sv
rtl/cbtm_skid.sv
rtl/cbtm_wheel_scan.sv
rtl/cbtm_wheel_coarse.sv
rtl/cbtm_wheel_list_fifo.sv
rtl/cbtm_wheel_drain.sv
rtl/cbtm_wheel.sv
syn/formal/cbtm_wheel_formal.sv
