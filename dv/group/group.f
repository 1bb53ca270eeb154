-f rtl/cbtm_reduced.f
dv/group/cbtm_group_tb.sv
