rtl/cbtm_pkg.sv
rtl/cbtm_run_pkg.sv
rtl/cbtm_ram_1r1w.sv
rtl/cbtm_run_chain.sv
rtl/cbtm_run_rank.sv
rtl/cbtm_run_ring.sv
rtl/cbtm_run_keys.sv
rtl/cbtm_run_slot.sv
