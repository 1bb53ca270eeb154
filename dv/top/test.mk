# Top-level testbench: one Verilator build per configuration, tests chosen with +TEST.

TOP_BUILD := $(BUILD)/top
TOP_TB_SOURCES := dv/top/cbtm_tb.sv dv/top/cbtm_tb_tests.svh dv/top/cbtm_tb_park.svh dv/top/cbtm_tb_rate.svh \
	dv/top/cbtm_tb_latency.svh dv/top/cbtm_tb_review.svh dv/top/cbtm_tb_run.svh dv/top/cbtm_tb_run_plan.svh \
	dv/top/cbtm_tb_verify.svh dv/top/cbtm_tb_group.svh
TOP_MODEL_SOURCES := dv/model/cbtm_model.c dv/model/cbtm_model.h dv/policer/cbtm_policer.h
TOP_CFLAGS := -std=c11 -O2 -Wall -Wextra -Idv/policer

TOP_POLICER := dv/policer/cbtm_policer.c

# Time base 40,000,000 ticks (8,000 cycles) before the wrap
TOP_WRAP_NOW := 48\'hFFFF_FD9D_A600

TOP_VERILATOR_FLAGS := $(VERILATOR_TEST_FLAGS) --coverage-user --timescale 1ns/1ps -Idv/top \
	--top-module cbtm_tb -MAKEFLAGS --file=$(abspath dv/top/coroutine.mk) $(TOP_EXTRA_FLAGS)

TOP_FILELIST_default := -f rtl/cbtm.f
TOP_FILELIST_reduced := -f rtl/cbtm_reduced.f
TOP_FILELIST_wrap := -f rtl/cbtm_reduced.f -GNOW_AT_RESET=$(TOP_WRAP_NOW)

# The wrap build runs the longest tests, whose time goes to the RTL, the
# sampled values of the bound checkers and the bench monitors. These run
# about a quarter faster at -O2, which roughly doubles the compile time
# outside the coroutine file, so only this build pays it.
TOP_OPT_wrap := -O2

# TEST LIST AND SEEDS
TOP_TESTS_reduced := top_smoke top_random_reduced top_rejects top_reset top_r1_rate top_r4_inflight \
	top_pause top_timely top_r9_debt_clamp top_r10_stalled_commit top_s4_group_rate top_s6_stamp_hold \
	top_r3_group_classes top_random_rejects top_counters_live top_eligible_flag top_rate_cut top_burst_full \
	top_commit_waiting top_paused_pick top_latency_group
TOP_TESTS_wrap := top_r5_sparse top_slow_wheel_wrap top_wrap_slow top_burst_wrap
TOP_TESTS_default := top_random_default top_latency top_turnaround top_r6_empty top_r8_one_class \
	top_utilization top_r7_wheel_level1 top_one_slot top_scale_256_c4 top_scale_256_c8 top_scale_1024_c4 \
	top_scale_1024_c8 top_scale_8192_c4 top_scale_8192_c8

# Parking, rate and latency tests keep their lists and seeds in their own fragments
include dv/top/park.mk
include dv/top/rate.mk
include dv/top/latency.mk
include dv/top/review.mk
include dv/top/run.mk
include dv/top/verify.mk
include dv/top/group.mk

TESTS += top_model_selftest $(TOP_TESTS_reduced) $(TOP_TESTS_wrap) $(TOP_TESTS_default)

TOP_SEED_top_smoke := 11
TOP_SEED_top_random_reduced := 23
TOP_SEED_top_rejects := 5
TOP_SEED_top_reset := 41
TOP_SEED_top_r1_rate := 3
TOP_SEED_top_r4_inflight := 17
TOP_SEED_top_pause := 29
TOP_SEED_top_timely := 31
TOP_SEED_top_r5_sparse := 7
TOP_SEED_top_random_default := 53
TOP_SEED_top_latency := 2
TOP_SEED_top_latency_group := 3
TOP_SEED_top_turnaround := 13
TOP_SEED_top_r6_empty := 19
TOP_SEED_top_r8_one_class := 37
TOP_SEED_top_utilization := 47
TOP_SEED_top_r9_debt_clamp := 59
TOP_SEED_top_r10_stalled_commit := 61
TOP_SEED_top_s4_group_rate := 67
TOP_SEED_top_s6_stamp_hold := 71
TOP_SEED_top_r3_group_classes := 73
TOP_SEED_top_r7_wheel_level1 := 79
TOP_SEED_top_slow_wheel_wrap := 83
TOP_SEED_top_random_rejects := 89
TOP_SEED_top_counters_live := 97
TOP_SEED_top_eligible_flag := 101
TOP_SEED_top_rate_cut := 103
TOP_SEED_top_burst_full := 107
TOP_SEED_top_burst_wrap := 109
TOP_SEED_top_commit_waiting := 113
TOP_SEED_top_paused_pick := 127
TOP_SEED_top_wrap_slow := 131
TOP_SEED_top_one_slot := 137
TOP_SEED_top_scale_256_c4 := 139
TOP_SEED_top_scale_256_c8 := 149
TOP_SEED_top_scale_1024_c4 := 151
TOP_SEED_top_scale_1024_c8 := 157
TOP_SEED_top_scale_8192_c4 := 163
TOP_SEED_top_scale_8192_c8 := 167

# MODEL
$(TOP_BUILD)/model/libcbtm_model.a: $(TOP_MODEL_SOURCES) $(TOP_POLICER)
	@mkdir -p $(@D)
	$(CC) $(TOP_CFLAGS) -c dv/model/cbtm_model.c -o $(@D)/cbtm_model.o
	$(CC) $(TOP_CFLAGS) -c $(TOP_POLICER) -o $(@D)/cbtm_policer.o
	$(AR) rcs $@ $(@D)/cbtm_model.o $(@D)/cbtm_policer.o

$(TOP_BUILD)/model/cbtm_model_test: $(TOP_MODEL_SOURCES) dv/model/cbtm_model_test.c $(TOP_POLICER)
	@mkdir -p $(@D)
	$(CC) $(TOP_CFLAGS) -o $@ dv/model/cbtm_model.c dv/model/cbtm_model_test.c $(TOP_POLICER) -lm

# Files that several simulator builds wait for, made ahead of them by
# scripts/run_tests
.PHONY: test-prerequisites
test-prerequisites: $(TOP_BUILD)/model/libcbtm_model.a

.PHONY: test-top_model_selftest
test-top_model_selftest: $(TOP_BUILD)/model/cbtm_model_test
	$< | tee $(TOP_BUILD)/model/selftest.log
	grep -q '^PASS cbtm_model self-test' $(TOP_BUILD)/model/selftest.log

# SIMULATORS
# The Verilator makefile does not track the model library, so the old binary
# is removed to force the link.
$(TOP_BUILD)/%/Vcbtm_tb: $(TOP_TB_SOURCES) $(RTL_SOURCES) $(TOP_BUILD)/model/libcbtm_model.a dv/top/coroutine.mk
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(if $(TOP_OPT_$*),-MAKEFLAGS CBTM_OPT_FAST=$(TOP_OPT_$*)) \
		$(TOP_FILELIST_$*) -f rtl/cbtm_chk.f dv/top/cbtm_tb.sv \
		$(abspath $(TOP_BUILD)/model/libcbtm_model.a) -LDFLAGS -lm --Mdir $(@D)/obj -o ../Vcbtm_tb \
		>$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PRECIOUS: $(TOP_BUILD)/%/Vcbtm_tb

# RUNS
define TOP_RUN
.PHONY: test-$(1)
test-$(1): $(TOP_BUILD)/$(2)/Vcbtm_tb
	@mkdir -p $(TOP_BUILD)/$(1)
	$(TOP_BUILD)/$(2)/Vcbtm_tb +TEST=$(1) +SEED=$(TOP_SEED_$(1)) +verilator+seed+$(TOP_SEED_$(1)) \
		+verilator+rand+reset+2 +verilator+coverage+file+$(TOP_BUILD)/$(1)/coverage.dat \
		>$(TOP_BUILD)/$(1)/sim.log 2>&1; echo "exit $$$$?" >>$(TOP_BUILD)/$(1)/sim.log
	@grep -E '^(MEASURE|SUMMARY|INFO|TB ERROR|MODEL ERROR|PASS|FAIL)' $(TOP_BUILD)/$(1)/sim.log | head -n 80
	@dv/top/cover_summary $(TOP_BUILD)/$(1)/coverage.dat
	@grep -q '^PASS $(1)$$$$' $(TOP_BUILD)/$(1)/sim.log && grep -q '^exit 0$$$$' $(TOP_BUILD)/$(1)/sim.log
endef

$(foreach t,$(TOP_TESTS_reduced),$(eval $(call TOP_RUN,$(t),reduced)))
$(foreach t,$(TOP_TESTS_wrap),$(eval $(call TOP_RUN,$(t),wrap)))
$(foreach t,$(TOP_TESTS_default),$(eval $(call TOP_RUN,$(t),default)))

# RUN SLOTS IN USE
# Every top-level test also runs on builds with the run slots in use, for
# example make test-runs-top_smoke. The builds go to $(BUILD)/runs and the
# targets stay out of make test, because the shipped builds keep the slots
# at zero.
TOP_RUNS_TESTS := $(addprefix test-runs-,$(TOP_TESTS_reduced) $(TOP_TESTS_wrap) $(TOP_TESTS_default))

.PHONY: $(TOP_RUNS_TESTS)
$(TOP_RUNS_TESTS): test-runs-%:
	$(MAKE) --no-print-directory BUILD=$(BUILD)/runs TOP_EXTRA_FLAGS=+define+CBTM_RUNS_ON test-$*
