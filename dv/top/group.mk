# Over-rate groups of 64-byte bursts, random group traffic with writes of the release lead and lookahead
TOP_TESTS_default += top_park_s3_burst64 top_park_s3_burst64_small

TOP_SEED_top_park_s3_burst64 := 389
TOP_SEED_top_park_s3_burst64_small := 397
TOP_TESTS_reduced += top_group_random_lead
TOP_TESTS_wrap += top_group_random_lead_wrap

TOP_SEED_top_group_random_lead := 401
TOP_SEED_top_group_random_lead_wrap := 409
