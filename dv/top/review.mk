# Counter access under load, descriptor limits during a pause, group commits under traffic
TOP_TESTS_reduced += top_counter_load top_pause_limits top_group_commit_traffic

TOP_SEED_top_counter_load := 223
TOP_SEED_top_pause_limits := 227
TOP_SEED_top_group_commit_traffic := 229
