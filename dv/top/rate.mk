# Rate accuracy tests
TOP_TESTS_reduced += top_rate_fast_short top_rate_fast_long top_rate_10g top_rate_1g
TOP_TESTS_wrap += top_rate_slow_jumbo
TOP_TESTS_default += top_rate_r2 top_rate_s2

TOP_SEED_top_rate_fast_short := 173
TOP_SEED_top_rate_fast_long := 179
TOP_SEED_top_rate_10g := 181
TOP_SEED_top_rate_1g := 191
TOP_SEED_top_rate_slow_jumbo := 193
TOP_SEED_top_rate_r2 := 197
TOP_SEED_top_rate_s2 := 199
