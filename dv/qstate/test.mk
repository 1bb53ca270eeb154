TESTS += qstate

QSTATE_BUILD := $(BUILD)/qstate
QSTATE_SOURCES := \
	rtl/cbtm_pkg.sv \
	rtl/if/cbtm_cfg_if.sv \
	rtl/if/cbtm_time_if.sv \
	rtl/if/cbtm_act_if.sv \
	rtl/if/cbtm_calc_if.sv \
	rtl/if/cbtm_feedback_if.sv \
	rtl/if/cbtm_entry_if.sv \
	rtl/if/cbtm_count_if.sv \
	rtl/if/cbtm_run_if.sv \
	rtl/if/cbtm_seed_if.sv \
	rtl/cbtm_ram_1r1w.sv \
	rtl/cbtm_fifo.sv \
	rtl/cbtm_fifo_ram.sv \
	rtl/cbtm_qstate.sv \
	rtl/cbtm_qstate_route.sv \
	rtl/cbtm_qstate_scrub.sv \
	rtl/cbtm_qstate_activate.sv \
	rtl/cbtm_qstate_entry_fifo.sv \
	rtl/cbtm_qstate_issue.sv \
	rtl/chk/cbtm_fifo_checker.sv \
	rtl/chk/cbtm_fifo_ram_checker.sv \
	rtl/chk/cbtm_handshake_checker.sv \
	rtl/chk/cbtm_prim_bind.sv \
	rtl/chk/cbtm_qstate_checker.sv \
	rtl/chk/cbtm_qstate_bind.sv \
	dv/qstate/cbtm_qstate_calc_model.sv \
	dv/qstate/cbtm_qstate_tb.sv

# Reduced build, so that the scrubber can visit every queue in a short run
test-qstate:
	@mkdir -p $(QSTATE_BUILD)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) +define+CBTM_REDUCED --top-module cbtm_qstate_tb \
		--Mdir $(QSTATE_BUILD)/obj -o Vcbtm_qstate_tb $(QSTATE_SOURCES) >$(QSTATE_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(QSTATE_BUILD)/build.log; exit 1; }
	$(QSTATE_BUILD)/obj/Vcbtm_qstate_tb +verilator+rand+reset+2 +verilator+seed+7 \
		| tee $(QSTATE_BUILD)/run.log; test $${PIPESTATUS[0]} -eq 0
	grep -q '^PASS qstate' $(QSTATE_BUILD)/run.log

# The same testbench around the real calculator, for the entry and contract rules only
TESTS += qstate_calc

QSTATE_CALC_SOURCES := $(filter-out dv/qstate/cbtm_qstate_calc_model.sv,$(QSTATE_SOURCES)) \
	rtl/cbtm_calc.sv \
	rtl/cbtm_calc_mult.sv \
	rtl/chk/cbtm_calc_checker.sv \
	rtl/chk/cbtm_calc_bind.sv \
	dv/calc/calc_ref.c

test-qstate_calc:
	@mkdir -p $(QSTATE_BUILD)/calc
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) +define+CBTM_REDUCED +define+QSTATE_REAL_CALC -Idv/calc \
		--top-module cbtm_qstate_tb --Mdir $(QSTATE_BUILD)/calc/obj -o Vcbtm_qstate_tb \
		$(QSTATE_CALC_SOURCES) >$(QSTATE_BUILD)/calc/build.log 2>&1 \
		|| { tail -n 40 $(QSTATE_BUILD)/calc/build.log; exit 1; }
	$(QSTATE_BUILD)/calc/obj/Vcbtm_qstate_tb +verilator+rand+reset+2 +verilator+seed+7 \
		| tee $(QSTATE_BUILD)/calc/run.log; test $${PIPESTATUS[0]} -eq 0
	grep -q '^PASS qstate' $(QSTATE_BUILD)/calc/run.log

# Default build, 8,192 queues
TESTS += qstate_default

QSTATE_DEFAULT_BUILD := $(QSTATE_BUILD)/default

test-qstate_default:
	@mkdir -p $(QSTATE_DEFAULT_BUILD)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module cbtm_qstate_tb \
		--Mdir $(QSTATE_DEFAULT_BUILD)/obj -o Vcbtm_qstate_tb $(QSTATE_SOURCES) \
		>$(QSTATE_DEFAULT_BUILD)/build.log 2>&1 || { tail -n 40 $(QSTATE_DEFAULT_BUILD)/build.log; exit 1; }
	$(QSTATE_DEFAULT_BUILD)/obj/Vcbtm_qstate_tb +verilator+rand+reset+2 +verilator+seed+7 \
		| tee $(QSTATE_DEFAULT_BUILD)/run.log; test $${PIPESTATUS[0]} -eq 0
	grep -q '^PASS qstate' $(QSTATE_DEFAULT_BUILD)/run.log

# Default build, both lane rates against one op per cycle
TESTS += qstate_rate

QSTATE_RATE_BUILD := $(QSTATE_BUILD)/rate

test-qstate_rate:
	@mkdir -p $(QSTATE_RATE_BUILD)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module cbtm_qstate_tb \
		--Mdir $(QSTATE_RATE_BUILD)/obj -o Vcbtm_qstate_tb $(QSTATE_SOURCES) \
		>$(QSTATE_RATE_BUILD)/build.log 2>&1 || { tail -n 40 $(QSTATE_RATE_BUILD)/build.log; exit 1; }
	$(QSTATE_RATE_BUILD)/obj/Vcbtm_qstate_tb +verilator+rand+reset+2 +verilator+seed+7 +exact_rate \
		| tee $(QSTATE_RATE_BUILD)/run.log; test $${PIPESTATUS[0]} -eq 0
	grep -q '^PASS qstate rate' $(QSTATE_RATE_BUILD)/run.log

# Same-queue runs of one queue against the reference, real calculator
TESTS += qstate_run_back_to_back

QSTATE_RUN_BUILD := $(QSTATE_BUILD)/run

test-qstate_run_back_to_back:
	@mkdir -p $(QSTATE_RUN_BUILD)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) +define+CBTM_REDUCED +define+QSTATE_REAL_CALC -Idv/calc \
		--top-module cbtm_qstate_tb --Mdir $(QSTATE_RUN_BUILD)/obj -o Vcbtm_qstate_tb \
		$(QSTATE_CALC_SOURCES) >$(QSTATE_RUN_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(QSTATE_RUN_BUILD)/build.log; exit 1; }
	$(QSTATE_RUN_BUILD)/obj/Vcbtm_qstate_tb +verilator+rand+reset+2 +verilator+seed+7 +runs \
		| tee $(QSTATE_RUN_BUILD)/run.log; test $${PIPESTATUS[0]} -eq 0
	grep -q '^PASS qstate runs' $(QSTATE_RUN_BUILD)/run.log
