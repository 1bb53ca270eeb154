rtl/chk/cbtm_run_chain_checker.sv
rtl/chk/cbtm_run_chain_bind.sv
rtl/chk/cbtm_run_rank_checker.sv
rtl/chk/cbtm_run_rank_bind.sv
rtl/chk/cbtm_run_ring_checker.sv
rtl/chk/cbtm_run_ring_bind.sv
