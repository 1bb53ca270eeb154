# Dispatch, group limiter and wire unit together, with the pop answered after
# two and after three cycles

TESTS += dispatch

DISPATCH_BUILD := $(BUILD)/dispatch
DISPATCH_SEED ?= 1
DISPATCH_SOURCES := $(RTL_SOURCES) $(wildcard dv/dispatch/*.sv dv/dispatch/*.f)
DISPATCH_RUN_ARGS := +verilator+seed+$(DISPATCH_SEED) +verilator+rand+reset+2

$(DISPATCH_BUILD)/Vcbtm_dispatch_tb: $(DISPATCH_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) -f dv/dispatch/dispatch.f -f rtl/cbtm_chk.f \
		--top-module cbtm_dispatch_tb --Mdir $(@D)/obj -o ../Vcbtm_dispatch_tb

.PHONY: test-dispatch

test-dispatch: $(DISPATCH_BUILD)/Vcbtm_dispatch_tb
	$< $(DISPATCH_RUN_ARGS) +pop_latency=2
	$< $(DISPATCH_RUN_ARGS) +pop_latency=3

# Wire end exactly at the edge of the ahead window, with frames right behind
# it
TESTS += dispatch-window-edge

.PHONY: test-dispatch-window-edge

test-dispatch-window-edge: $(DISPATCH_BUILD)/Vcbtm_dispatch_tb
	$< $(DISPATCH_RUN_ARGS) +pop_latency=2 +window_edge
