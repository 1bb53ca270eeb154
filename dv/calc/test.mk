TESTS += calc calc_debt_window calc_full_bucket calc_random_chain

CALC_SOURCES := rtl/cbtm_pkg.sv rtl/if/cbtm_calc_if.sv rtl/cbtm_calc_mult.sv rtl/cbtm_calc.sv \
	rtl/chk/cbtm_calc_checker.sv rtl/chk/cbtm_calc_bind.sv dv/calc/cbtm_calc_tb.sv \
	dv/calc/calc_ref.c
CALC_INCLUDES := dv/calc/cbtm_calc_ref_imports.svh
CALC_SIM := $(BUILD)/calc/Vcbtm_calc_tb
CALC_RUN := +verilator+rand+reset+2 +verilator+seed+1 +seed=1

# The bench's initial block becomes an 11 MB coroutine file, which
# dv/top/coroutine.mk builds at -O0 while the other files stay at -O2.
$(CALC_SIM): $(CALC_SOURCES) $(CALC_INCLUDES) dv/top/coroutine.mk
	@mkdir -p $(BUILD)/calc
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module cbtm_calc_tb --Mdir $(BUILD)/calc -Idv/calc \
		-o Vcbtm_calc_tb -MAKEFLAGS --file=$(abspath dv/top/coroutine.mk) -MAKEFLAGS CBTM_OPT_FAST=-O2 \
		$(CALC_SOURCES)

test-calc: $(CALC_SIM)
	$(CALC_SIM) $(CALC_RUN) +scenario=main

test-calc_debt_window: $(CALC_SIM)
	$(CALC_SIM) $(CALC_RUN) +scenario=debt_window

test-calc_full_bucket: $(CALC_SIM)
	$(CALC_SIM) $(CALC_RUN) +scenario=full_bucket

test-calc_random_chain: $(CALC_SIM)
	$(CALC_SIM) $(CALC_RUN) +scenario=random_chain
