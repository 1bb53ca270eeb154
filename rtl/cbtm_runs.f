+define+CBTM_RUNS_ON
-f rtl/cbtm_reduced.f
