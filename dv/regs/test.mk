# Register block unit test, run on the default and the reduced build.
REGS_SOURCES := rtl/cbtm_pkg.sv rtl/if/cbtm_axil_if.sv rtl/if/cbtm_cfg_if.sv rtl/if/cbtm_count_if.sv \
	rtl/cbtm_ram_1r1w.sv rtl/cbtm_regs_mult.sv rtl/cbtm_regs_contract.sv rtl/cbtm_regs_shadow.sv \
	rtl/cbtm_regs_counter_bank.sv rtl/cbtm_regs_counters.sv rtl/cbtm_regs.sv \
	rtl/chk/cbtm_handshake_checker.sv rtl/chk/cbtm_regs_checker.sv rtl/chk/cbtm_regs_bind.sv \
	dv/regs/cbtm_regs_tb_if.sv dv/regs/cbtm_regs_test_pkg.sv dv/regs/cbtm_regs_tb.sv
REGS_SEED ?= 1
REGS_DEFINES_default :=
REGS_DEFINES_reduced := +define+CBTM_REDUCED

TESTS += regs

.PHONY: test-regs
test-regs:
	$(MAKE) --no-print-directory -j2 $(BUILD)/regs/default/run.log $(BUILD)/regs/reduced/run.log
	@for build in default reduced; do \
	  grep -q '^PASS regs' $(BUILD)/regs/$$build/run.log || exit 1; \
	  ! grep -q 'FAIL\|%Error' $(BUILD)/regs/$$build/run.log || exit 1; \
	done

$(BUILD)/regs/%/run.log: $(REGS_SOURCES) dv/regs/test.mk regs-always
	@mkdir -p $(BUILD)/regs/$*
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(REGS_DEFINES_$*) --Mdir $(BUILD)/regs/$* \
		--top-module cbtm_regs_tb -o sim $(REGS_SOURCES)
	$(BUILD)/regs/$*/sim +verilator+rand+reset+2 +verilator+seed+$(REGS_SEED) \
		> $@.tmp 2>&1; status=$$?; cat $@.tmp; mv $@.tmp $@; exit $$status

.PHONY: regs-always
regs-always:

# One build alone, for the mutation runs. Both are part of test-regs.
.PHONY: test-regs_default test-regs_reduced
test-regs_default test-regs_reduced: test-regs_%: $(BUILD)/regs/%/run.log
	grep -q '^PASS regs' $<
	! grep -q 'FAIL\|%Error' $<
