TESTS += run_chain run_rank run_ring run_keys

RUN_BUILD := $(BUILD)/run
RUN_UNIT_SOURCES := $(shell cat rtl/cbtm_units.f rtl/cbtm_units_chk.f)
RUN_RUN := +verilator+rand+reset+2 +verilator+seed+1 +seed=1
RUN_UNITS := run_chain run_rank run_ring run_keys

define RUN_UNIT_RULE
$(RUN_BUILD)/$(1)/Vcbtm_$(1)_tb: $(RUN_UNIT_SOURCES) dv/run/cbtm_$(1)_tb.sv dv/run/run_ref.c
	@mkdir -p $$(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module cbtm_$(1)_tb --Mdir $$(@D) \
		-o Vcbtm_$(1)_tb -CFLAGS -O2 $(RUN_UNIT_SOURCES) dv/run/cbtm_$(1)_tb.sv dv/run/run_ref.c
endef

$(foreach unit,$(RUN_UNITS),$(eval $(call RUN_UNIT_RULE,$(unit))))

.PHONY: test-run_chain test-run_rank test-run_ring test-run_keys

test-run_chain: $(RUN_BUILD)/run_chain/Vcbtm_run_chain_tb
	$< $(RUN_RUN) +cycles=2000000

test-run_rank: $(RUN_BUILD)/run_rank/Vcbtm_run_rank_tb
	$< $(RUN_RUN) +cycles=200000

test-run_ring: $(RUN_BUILD)/run_ring/Vcbtm_run_ring_tb
	$< $(RUN_RUN) +cycles=400000

test-run_keys: $(RUN_BUILD)/run_keys/Vcbtm_run_keys_tb
	$< $(RUN_RUN) +cycles=200000
