rtl/cbtm_pkg.sv
rtl/cbtm_run_pkg.sv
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
dv/desc_store/cbtm_desc_store_tb.sv
