# Over-rate groups of 64-byte bursts
TOP_TESTS_default += top_park_s3_burst64 top_park_s3_burst64_small

TOP_SEED_top_park_s3_burst64 := 389
TOP_SEED_top_park_s3_burst64_small := 397
