# Group limiter alone in the reduced build, with stand-ins for the scheduler,
# dispatch, the register block and the time base

TESTS += group group_seeds group_model group_model_faults group_short_resets group_short_resets_seeds \
	group_charge_timer group_disable_drain group_lead_raise group_late_timer group_recharge_timer

GROUP_BUILD := $(BUILD)/group
GROUP_SEED ?= 1
GROUP_SOURCES := $(RTL_SOURCES) $(wildcard dv/group/*.sv dv/group/*.f)
GROUP_RUN_ARGS := +verilator+seed+$(GROUP_SEED) +verilator+rand+reset+2 +seed=$(GROUP_SEED)

$(GROUP_BUILD)/Vcbtm_group_tb: $(GROUP_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) -f dv/group/group.f -f rtl/cbtm_chk.f \
		--top-module cbtm_group_tb --Mdir $(@D)/obj -o ../Vcbtm_group_tb

# The same bench around a behavioural limiter, which shows that the bench
# passes a limiter that follows the rules
$(GROUP_BUILD)/Vcbtm_group_model_tb: $(GROUP_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) +define+GROUP_MODEL -f dv/group/group.f \
		dv/group/cbtm_group_model.sv --top-module cbtm_group_tb --Mdir $(@D)/model_obj \
		-o ../Vcbtm_group_model_tb

# Run a binary and require its PASS line
group_run = $(1) $(GROUP_RUN_ARGS) $(3) > $(GROUP_BUILD)/$(2).log 2>&1; \
	status=$$?; cat $(GROUP_BUILD)/$(2).log; \
	[[ $$status -eq 0 ]] && grep -q '^PASS group:' $(GROUP_BUILD)/$(2).log

.PHONY: test-group test-group_seeds test-group_model test-group_model_faults \
	test-group_short_resets test-group_short_resets_seeds test-group_charge_timer \
	test-group_disable_drain test-group_lead_raise test-group_late_timer test-group_recharge_timer

test-group: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group)

# Ten more seeds of the same bench, each in its own log
GROUP_SEEDS := 2 3 4 5 6 7 8 9 10 11

test-group_seeds: $(GROUP_BUILD)/Vcbtm_group_tb
	@failed=""; for seed in $(GROUP_SEEDS); do \
	  log=$(GROUP_BUILD)/group_seed_$$seed.log; \
	  $< +verilator+seed+$$seed +verilator+rand+reset+2 +seed=$$seed > $$log 2>&1; \
	  if [[ $$? -eq 0 ]] && grep -q '^PASS group:' $$log; then \
	    echo "seed $$seed: pass"; \
	  else \
	    echo "seed $$seed: fail"; grep '^errors\|^FAIL\|Assertion' $$log; failed="$$failed $$seed"; \
	  fi; \
	done; \
	if [[ -n "$$failed" ]]; then echo "failing seeds:$$failed"; exit 1; fi

# A group timer set from the charges, alone
test-group_charge_timer: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group_charge_timer,+phase=charge_timer)

# A disabling commit with entries parked in two classes under traffic, with
# the list order of new entries checked
test-group_disable_drain: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group_disable_drain,+phase=disable_drain)

# A group brought within R by a raise of R, by a departure that leaves its
# timer from the charges late, and by a send charged less under the contract
# in force than its stored charge
test-group_lead_raise: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group_lead_raise,+phase=lead_raise)

test-group_late_timer: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group_late_timer,+phase=late_timer)

test-group_recharge_timer: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group_recharge_timer,+phase=recharge_timer)

test-group_model: $(GROUP_BUILD)/Vcbtm_group_model_tb
	$(call group_run,$<,group_model)

# The same bench with resets of one to four cycles just after a pick, on
# seed 1 and on the ten seeds above
test-group_short_resets: $(GROUP_BUILD)/Vcbtm_group_tb
	$(call group_run,$<,group_short_resets,+short_resets)

test-group_short_resets_seeds: $(GROUP_BUILD)/Vcbtm_group_tb
	@failed=""; for seed in $(GROUP_SEEDS); do \
	  log=$(GROUP_BUILD)/group_short_resets_seed_$$seed.log; \
	  $< +verilator+seed+$$seed +verilator+rand+reset+2 +seed=$$seed +short_resets > $$log 2>&1; \
	  if [[ $$? -eq 0 ]] && grep -q '^PASS group:' $$log; then \
	    echo "seed $$seed: pass"; \
	  else \
	    echo "seed $$seed: fail"; grep '^errors\|^FAIL\|Assertion' $$log; failed="$$failed $$seed"; \
	  fi; \
	done; \
	if [[ -n "$$failed" ]]; then echo "failing seeds:$$failed"; exit 1; fi

# Deliberate test faults in the behavioural limiter, each of which the bench
# must fail. They live in the bench's own model, never in the RTL.
#   1  no parking: every entry is sent at once
#   2  a parked list returns its tail first
#   3  a failing return pass arms no timer
#   4  charges of paused classes count toward the projected eligible time
#   5  heads of paused classes are returned
#   6  a bounced entry goes to the tail of its list
#   7  a pending commit is never applied
#   8  a pending commit is applied with lookups of its group outstanding
#   9  charges of lower classes count toward the projection
#   10 admission reads E_g without a departure write of this or the last cycle
#   11 a return pass reads E_g without a departure write of this or the last cycle
#   12 a parked entry keeps the charge of its admission across a commit
#   13 a commit clears the full flag that the scrubber set up to 16 cycles before it
#   14 admission reads E_g from before a commit applied up to 8 cycles earlier
#   15 the projection misses the charges of entries sent in the last four cycles
#   16 admission reads the full flag without a departure write of this or the last cycle
#   17 a return pass reads the full flag without a departure write of this or the last cycle
#   18 admission misses the second of two departure writes in consecutive cycles
#   19 a departure update asks for no return pass while a group timer is armed
GROUP_MODEL_FAULTS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19

test-group_model_faults: $(GROUP_BUILD)/Vcbtm_group_model_tb
	@missed=0; for fault in $(GROUP_MODEL_FAULTS); do \
	  if $(call group_run,$<,group_fault_$$fault,+model_fault=$$fault) > /dev/null; then \
	    echo "fault $$fault: not caught"; missed=1; \
	  else \
	    echo "fault $$fault: caught"; grep '^errors\|^FAIL\|Assertion' $(GROUP_BUILD)/group_fault_$$fault.log; \
	  fi; \
	done; [[ $$missed -eq 0 ]]
