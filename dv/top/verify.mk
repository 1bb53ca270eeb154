# Group class shares and rates, reset handshakes, counter reads behind a commit, release lead changes
TOP_TESTS_reduced += top_group_class_share top_reset_readies top_counter_behind_commit top_reset_near_pick \
	top_release_lead_lowered
TOP_TESTS_default += top_group_util_4x50g_peak50 top_group_util_4x50g_peak200 top_group_util_1x200g \
	top_group_util_1x150g_classes top_group_util_50g_classes top_release_lead_spike

TOP_SEED_top_group_class_share := 281
TOP_SEED_top_group_util_4x50g_peak50 := 283
TOP_SEED_top_group_util_4x50g_peak200 := 293
TOP_SEED_top_group_util_1x200g := 307
TOP_SEED_top_group_util_1x150g_classes := 359
TOP_SEED_top_group_util_50g_classes := 367
TOP_SEED_top_reset_readies := 311
TOP_SEED_top_counter_behind_commit := 313
TOP_SEED_top_reset_near_pick := 317
TOP_SEED_top_release_lead_lowered := 331
TOP_SEED_top_release_lead_spike := 383
