# Same-queue run tests
TOP_TESTS_reduced += top_run_line_rate top_run_pause top_run_stop top_run_commit top_run_reset top_run_idle \
	top_run_group top_run_commit_held top_run_park top_run_burst top_run_slots top_run_limits top_run_due_date

TOP_SEED_top_run_line_rate := 233
TOP_SEED_top_run_pause := 239
TOP_SEED_top_run_stop := 241
TOP_SEED_top_run_commit := 251
TOP_SEED_top_run_reset := 257
TOP_SEED_top_run_idle := 263
TOP_SEED_top_run_group := 269
TOP_SEED_top_run_commit_held := 271
TOP_SEED_top_run_park := 277
TOP_SEED_top_run_burst := 337
TOP_SEED_top_run_slots := 347
TOP_SEED_top_run_limits := 349
TOP_SEED_top_run_due_date := 353
