TESTS += wheel wheel_reduced wheel_coarse wheel_groups wheel_lead wheel_lead_spike

WHEEL_DIR := $(BUILD)/wheel
WHEEL_SOURCES := rtl/cbtm_pkg.sv rtl/cbtm_run_pkg.sv rtl/if/cbtm_entry_if.sv rtl/if/cbtm_cfg_if.sv \
	rtl/if/cbtm_time_if.sv rtl/cbtm_ram_1r1w.sv rtl/cbtm_fifo.sv rtl/cbtm_fifo_ram.sv rtl/cbtm_skid.sv \
	rtl/cbtm_wheel.sv rtl/cbtm_wheel_scan.sv rtl/cbtm_wheel_list_fifo.sv \
	rtl/cbtm_wheel_drain.sv rtl/cbtm_wheel_coarse.sv dv/wheel/cbtm_wheel_tb.sv
WHEEL_DEPENDS := $(WHEEL_SOURCES) rtl/cbtm_chk.f $(wildcard rtl/chk/*.sv) rtl/lint/verilator.vlt
WHEEL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+11

# Build one testbench binary per package build
$(WHEEL_DIR)/default/Vcbtm_wheel_tb: $(WHEEL_DEPENDS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) -Mdir $(@D) --top-module cbtm_wheel_tb \
		$(WHEEL_SOURCES) -f rtl/cbtm_chk.f

$(WHEEL_DIR)/reduced/Vcbtm_wheel_tb: $(WHEEL_DEPENDS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) -Mdir $(@D) --top-module cbtm_wheel_tb \
		+define+CBTM_REDUCED $(WHEEL_SOURCES) -f rtl/cbtm_chk.f

# A wheel of its own for the group timers has NUM_GROUPS nodes (512 in the default build)
$(WHEEL_DIR)/groups/Vcbtm_wheel_tb: $(WHEEL_DEPENDS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) -Mdir $(@D) --top-module cbtm_wheel_tb -GNODES=512 \
		$(WHEEL_SOURCES) -f rtl/cbtm_chk.f

# Run a binary with a test name and require its PASS line
wheel_run = $(1) $(WHEEL_RUN_FLAGS) +test=$(2) > $(WHEEL_DIR)/$(2).log 2>&1; \
	status=$$?; cat $(WHEEL_DIR)/$(2).log; \
	[[ $$status -eq 0 ]] && grep -q '^PASS $(2):' $(WHEEL_DIR)/$(2).log

.PHONY: test-wheel test-wheel_reduced test-wheel_coarse test-wheel_groups test-wheel_lead \
	test-wheel_lead_spike

test-wheel: $(WHEEL_DIR)/default/Vcbtm_wheel_tb
	$(call wheel_run,$<,wheel)

test-wheel_reduced: $(WHEEL_DIR)/reduced/Vcbtm_wheel_tb
	$(call wheel_run,$<,wheel_reduced)

test-wheel_coarse: $(WHEEL_DIR)/default/Vcbtm_wheel_tb
	$(call wheel_run,$<,wheel_coarse)

test-wheel_groups: $(WHEEL_DIR)/groups/Vcbtm_wheel_tb
	$(call wheel_run,$<,wheel_groups)

# RELEASE_LEAD written to random values while entries wait
test-wheel_lead: $(WHEEL_DIR)/default/Vcbtm_wheel_tb
	$(call wheel_run,$<,wheel_lead)

# RELEASE_LEAD raised and lowered again within 12 cycles while entries wait in levels 0 and 1
test-wheel_lead_spike: $(WHEEL_DIR)/default/Vcbtm_wheel_tb
	$(call wheel_run,$<,wheel_lead_spike)
