# Group parking tests
TOP_TESTS_reduced += top_park_s1 top_park_s5 top_park_events top_park_classes
TOP_TESTS_default += top_park_s3 top_park_r2 top_park_over

TOP_SEED_top_park_s1 := 173
TOP_SEED_top_park_s3 := 179
TOP_SEED_top_park_r2 := 181
TOP_SEED_top_park_s5 := 191
TOP_SEED_top_park_over := 193
TOP_SEED_top_park_events := 197
TOP_SEED_top_park_classes := 199
