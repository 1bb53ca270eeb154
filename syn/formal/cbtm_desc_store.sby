[tasks]
bmc
second

[options]
mode bmc
depth 13
timeout 300

[engines]
abc bmc3

[script]
bmc:
read_slang -U SYNTHESIS -D FORMAL -D CBTM_FORMAL --top cbtm_desc_store_formal \
  cbtm_pkg.sv cbtm_axis_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_act_if.sv cbtm_pop_if.sv \
  cbtm_count_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_desc_free.sv cbtm_desc_store.sv cbtm_desc_store_shadow.sv \
  cbtm_desc_store_formal.sv
--
second:
read_slang -U SYNTHESIS -D FORMAL -D CBTM_FORMAL -D CBTM_SECOND_LINK --top cbtm_desc_store_formal \
  cbtm_pkg.sv cbtm_axis_if.sv cbtm_cfg_if.sv cbtm_time_if.sv cbtm_act_if.sv cbtm_pop_if.sv \
  cbtm_count_if.sv cbtm_ram_1r1w.sv cbtm_fifo.sv cbtm_fifo_ram.sv cbtm_desc_free.sv cbtm_desc_store.sv cbtm_desc_store_shadow.sv \
  cbtm_desc_store_formal.sv
--
prep -top cbtm_desc_store_formal

[files]
rtl/cbtm_pkg.sv
rtl/if/cbtm_axis_if.sv
rtl/if/cbtm_cfg_if.sv
rtl/if/cbtm_time_if.sv
rtl/if/cbtm_act_if.sv
rtl/if/cbtm_pop_if.sv
rtl/if/cbtm_count_if.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_fifo.sv
rtl/cbtm_fifo_ram.sv
rtl/cbtm_desc_free.sv
rtl/cbtm_desc_store.sv
rtl/chk/cbtm_desc_store_shadow.sv
syn/formal/cbtm_desc_store_formal.sv
