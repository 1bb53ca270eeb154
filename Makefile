# Camelback-TM build, lint, elaboration and tests.

SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
TOP := cbtm_top
BUILDS := default reduced
FILELIST_default := rtl/cbtm.f
FILELIST_reduced := rtl/cbtm_reduced.f
# The reduced build with the run slots in use, linted and elaborated beside
# the shipped builds
FILELIST_runs := rtl/cbtm_runs.f
RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.vlt')

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# Options for every Verilator test build
VERILATOR_TEST_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS) --output-groups 0 rtl/lint/verilator.vlt

# COMPILER CACHE
# Every Verilator C++ compile goes through ccache when it is installed. The
# output groups are turned off above because Verilator otherwise joins its
# files into as many units as there are jobs, and a mutant row, built with
# one job, would then share no object with the unchanged bench. The cache
# and its base folder are those of the first make, so that a mutant copy
# under build/mutants finds the objects of the bench built here. Paths below
# the base folder are hashed relative to the compile folder, which is the
# same in a copy.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE ?= 6G
endif

TESTS :=

.PHONY: all ci ci-test ci-formal ci-mutants lint elab test synth list-tests clean

all: lint elab test

# The continuous integration run. Lint and elaboration are short
# single-threaded runs and go side by side. The simulator builds of the tests
# come next, alone, because the top-level builds take most of the memory.
# The mutants then run beside the tests, whose last part is a few long
# simulations, at a lower priority, so that their jobs take the cores that
# the tests leave idle. With four cores or more, the proofs run beside them
# too. On fewer cores the proofs run alone, right after lint, because the
# proof engines have wall-clock time limits. The descriptor store proof ran
# past its 300 s limit on a shared, loaded core. A failure of the proofs
# there is kept and reported at the end, after the tests have run.
CI_WIDE := $(shell [ $(JOBS) -ge 4 ] && echo yes)
CI_FORMAL_FAILED := $(BUILD)/ci-formal-failed

# On a wide machine the longest test starts first, beside lint and the
# other builds, because it sets the length of the run. On two cores it would
# share them with the proofs, whose engines have time limits.
CI_EARLY_TESTS := top_rate_slow_jumbo

# PRIORITIES
# On a wide machine the early test and the proofs stay at nice 0, every
# other step runs at nice 10 and the mutant pool at nice 19. With one nice
# value for all, the early test shared the cores equally with the builds,
# the tests and the proof jobs, and its wall time was more than twice its
# CPU time. The scheduler weighs a nice-0 process about nine times a nice-10
# one, so the early test keeps a core of its own, and the proofs, whose
# engines have wall-clock limits, share the cores only with it. On two cores
# nothing starts early and only the mutant pool runs below the tests.
ifeq ($(CI_WIDE),yes)
CI_NICE := 10
CI_MUTANT_NICE := 19
else
CI_NICE := 0
CI_MUTANT_NICE := 10
endif

ci:
	rm -f $(CI_FORMAL_FAILED)
ifeq ($(CI_WIDE),yes)
	scripts/run_tests --early-start $(CI_EARLY_TESTS)
endif
	nice -n $(CI_NICE) $(MAKE) --no-print-directory -j $(JOBS) --output-sync=target lint elab
ifneq ($(CI_WIDE),yes)
	$(MAKE) --no-print-directory ci-formal || touch $(CI_FORMAL_FAILED)
endif
	nice -n $(CI_NICE) scripts/run_tests --builds-only $(TESTS)
ifeq ($(CI_WIDE),yes)
	$(MAKE) --no-print-directory -j 3 ci-test ci-formal ci-mutants
else
	$(MAKE) --no-print-directory -j 2 ci-test ci-mutants
endif
	@command -v ccache >/dev/null && ccache --show-stats || true
	@if [ -e $(CI_FORMAL_FAILED) ]; then echo "ci: the proofs failed, see above"; exit 1; fi

ci-test:
	nice -n $(CI_NICE) $(MAKE) test

ci-formal:
	$(MAKE) formal

ci-mutants:
	nice -n $(CI_MUTANT_NICE) scripts/run_mutants --jobs $(JOBS)

# LINT
# Units that no build instantiates yet are linted and elaborated through
# their own tops, with the same rules.
UNITS := cbtm_run_chain cbtm_run_rank cbtm_run_ring

lint: $(addprefix lint-verilator-,$(BUILDS) runs) $(addprefix lint-slang-,$(BUILDS) runs) \
	$(addprefix lint-unit-,$(UNITS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(FILELIST_$*) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(FILELIST_$*) -f rtl/cbtm_chk.f --top-module $(TOP)

lint-slang-%:
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(FILELIST_$*) --top $(TOP)
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(FILELIST_$*) -f rtl/cbtm_chk.f --top $(TOP)

# slang reads the units beside the default build, so that the package
# items that only the build uses are used.
lint-unit-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/cbtm_units.f --top-module $*
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/cbtm_units.f -f rtl/cbtm_units_chk.f \
	  --top-module $*
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f rtl/cbtm.f --top $(TOP) --top $*
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f rtl/cbtm.f -f rtl/cbtm_chk.f \
	  --top $(TOP) --top $*

# Waivers, each with its reason:
#   unused-def: the checkers are bound, never instantiated, so slang sees them as unused definitions
#   unused-package-parameter: package constants are shared by all units and not every build uses each one
#   case-enum-explicit: a case over an enum may leave the remaining values to its default branch
SLANG_WAIVERS := -Wno-unused-def -Wno-unused-package-parameter -Wno-case-enum-explicit

# RTL FLOP COUNT
# Flop bits of one unit from yosys stat before mapping, a quick count beside
# synth-unit. RAM wrappers stay memories and are not counted.
STAT_FILELIST ?= rtl/cbtm_units.f

.PHONY: stat-unit
stat-unit:
	@mkdir -p $(BUILD)/stat
	$(YOSYS) -q -l $(BUILD)/stat/$(UNIT).log -c syn/stat_unit.tcl -- $(STAT_FILELIST) $(UNIT) \
		$(BUILD)/stat/$(UNIT).stat
	@grep '^stat:' $(BUILD)/stat/$(UNIT).log

# ELABORATION
elab: $(addprefix elab-,$(BUILDS) runs) $(addprefix elab-unit-,$(UNITS))

elab-unit-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- rtl/cbtm_units.f $* $(BUILD)/elab/$*.log

elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- $(FILELIST_$*) $(TOP) $(BUILD)/elab/$*.log

# COVERAGE
# Line and branch coverage of the RTL, outside CI because of its run time.
# It must be included ahead of the test fragments, which copy the test flags.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(abspath $(BUILD))/coverage
include dv/coverage.mk

# TESTS
-include dv/*/test.mk

test:
	scripts/run_tests $(TESTS)

list-tests:
	@echo $(TESTS)

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# Synthesis and static timing on ASAP7 at the slow corner. Each unit, each
# class heap, the group timer wheel and the four group blocks is synthesized
# by its own Yosys process, and the stitched netlist is timed as a whole.
SYNTH_DIR := $(BUILD)/synth
SYNTH_FILELIST ?= rtl/cbtm.f
SYNTH_JOBS ?= 4
STA ?= sta
SYNTH_LIB_FILES := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_LIBS := $(addprefix $(SYNTH_DIR)/lib/,$(patsubst %.gz,%,$(SYNTH_LIB_FILES)))
SYNTH_SECTIONS := 'CHECK SETUP' 'TNS AND WNS' 'BLOCK BOUNDARIES' 'SUMMARY' 'BLOCK SUMMARY' \
	'LAYOUT BLOCK SLACK' 'END'

.PHONY: synth synth-parts

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)/lib
	set -e; for file in $(SYNTH_LIB_FILES); do \
	  source=$(FLOW_HOME)/platforms/asap7/lib/NLDM/$$file; \
	  case $$file in \
	    *.gz) gzip -dc $$source > $(SYNTH_DIR)/lib/$${file%.gz} ;; \
	    *) cp $$source $(SYNTH_DIR)/lib/ ;; \
	  esac; \
	done
	CBTM_LIBS="$(SYNTH_LIBS)" CBTM_FILELIST=$(SYNTH_FILELIST) \
	  $(YOSYS) -q -l $(SYNTH_DIR)/read.log -c syn/synth_read.tcl -- $(SYNTH_DIR)
	@# Largest parts first, so that the longest jobs start early
	$(MAKE) --no-print-directory -j $(SYNTH_JOBS) synth-parts \
	  SYNTH_PARTS="$$(cd $(SYNTH_DIR)/parts && ls -S *.il | sed 's/\.il$$//')"
	cat $(SYNTH_DIR)/parts/*/flop_arrays.txt > $(SYNTH_DIR)/flop_arrays.txt
	@# Stitched netlist
	set -e; for part in $$(cat $(SYNTH_DIR)/parts.txt); do \
	  cat $(SYNTH_DIR)/parts/$$part.v; \
	done > $(SYNTH_DIR)/$(TOP).v
	CBTM_LIBS="$(SYNTH_LIBS)" CBTM_SYNTH_DIR=$(SYNTH_DIR) \
	  $(STA) -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/timing.rpt 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/timing.rpt; exit 1; }
	@for section in $(SYNTH_SECTIONS); do \
	  grep -q "^==== $$section" $(SYNTH_DIR)/timing.rpt || { echo "synth: section $$section missing from timing.rpt"; exit 1; }; \
	done
	python3 syn/unit_table.py $(SYNTH_DIR) > $(SYNTH_DIR)/units.txt
	@sed -n '/^==== SUMMARY/,/^==== END/p' $(SYNTH_DIR)/timing.rpt
	@cat $(SYNTH_DIR)/units.txt

synth-parts: $(addprefix $(SYNTH_DIR)/parts/,$(addsuffix .v,$(SYNTH_PARTS)))

$(SYNTH_DIR)/parts/%.v: $(SYNTH_DIR)/parts/%.il
	@echo "synth: $* (log in $(SYNTH_DIR)/parts/$*.log)"
	@CBTM_LIBS="$(SYNTH_LIBS)" $(YOSYS) -q -l $(SYNTH_DIR)/parts/$*.log -c syn/synth.tcl -- $(SYNTH_DIR) $*

# ONE UNIT
# A unit synthesized and timed alone, with the same libraries, abc settings
# and SDC as make synth, for example make synth-unit UNIT=cbtm_run_chain.
# UNIT_PARAMS sets parameters of the unit, for example UNIT_PARAMS=SLOTS=4.
UNIT ?=
UNIT_FILELIST ?= rtl/cbtm_units.f
UNIT_PARAMS ?=
UNIT_DIR := $(BUILD)/synth_unit/$(UNIT)
UNIT_SECTIONS := 'CHECK SETUP' 'TNS AND WNS' 'WORST PATH reg_to_reg' 'WORST PATH in_to_reg' \
	'WORST PATH to_out' 'SUMMARY' 'END'

.PHONY: synth-unit

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: UNIT is not set"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth-unit: FLOW_HOME is not set"; exit 1; }
	rm -rf $(UNIT_DIR)
	mkdir -p $(UNIT_DIR)/lib
	set -e; for file in $(SYNTH_LIB_FILES); do \
	  source=$(FLOW_HOME)/platforms/asap7/lib/NLDM/$$file; \
	  case $$file in \
	    *.gz) gzip -dc $$source > $(UNIT_DIR)/lib/$${file%.gz} ;; \
	    *) cp $$source $(UNIT_DIR)/lib/ ;; \
	  esac; \
	done
	CBTM_LIBS="$(addprefix $(UNIT_DIR)/lib/,$(patsubst %.gz,%,$(SYNTH_LIB_FILES)))" \
	  $(YOSYS) -q -l $(UNIT_DIR)/read.log -c syn/synth_unit_read.tcl -- $(UNIT_DIR) $(UNIT) $(UNIT_FILELIST) \
	  $(UNIT_PARAMS)
	CBTM_LIBS="$(addprefix $(UNIT_DIR)/lib/,$(patsubst %.gz,%,$(SYNTH_LIB_FILES)))" \
	  $(YOSYS) -q -l $(UNIT_DIR)/synth.log -c syn/synth.tcl -- $(UNIT_DIR) $(UNIT:cbtm_%=%)
	CBTM_LIBS="$(addprefix $(UNIT_DIR)/lib/,$(patsubst %.gz,%,$(SYNTH_LIB_FILES)))" \
	  CBTM_SYNTH_DIR=$(UNIT_DIR) CBTM_UNIT=$(UNIT) \
	  $(STA) -no_splash -exit syn/sta_unit.tcl > $(UNIT_DIR)/timing.rpt 2>&1 \
	  || { tail -n 20 $(UNIT_DIR)/timing.rpt; exit 1; }
	@for section in $(UNIT_SECTIONS); do \
	  grep -q "^==== $$section" $(UNIT_DIR)/timing.rpt || { echo "synth-unit: section $$section missing from timing.rpt"; exit 1; }; \
	done
	@sed -n '/^==== SUMMARY/,/^==== END/p' $(UNIT_DIR)/timing.rpt
	python3 syn/unit_figures.py $(UNIT_DIR)/parts/$(UNIT:cbtm_%=%)/stat.json $(UNIT) \
	  $(UNIT_DIR)/ram_shapes.txt

# MUTANTS
# One-line faults from dv/mutants/mutants.tsv, each run on its own copy under build/mutants.
.PHONY: mutants
mutants:
	scripts/run_mutants --jobs $(JOBS)

# FORMAL
# Every task must end in PASS. sby exits non-zero on FAIL, UNKNOWN, TIMEOUT
# and ERROR, and the status files are counted so that a task that never ran
# also fails.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TASKS := stream_fifo4 stream_fifo3 stream_skid stream_fiforam4 stream_fiforam5 stream_fiforam6 \
	stream_equiv4 stream_equiv5 stream_equiv6 desc_store_bmc desc_store_second wheel_bmc group_bmc \
	group_enabled group_return_lists group_return_proj group_return_pass group_return_pass_events \
	group_return_charges group_charge_prove
FORMAL_SIM_SOURCES := rtl/cbtm_ram_1r1w.sv rtl/cbtm_fifo_ram.sv rtl/cbtm_fifo.sv rtl/cbtm_skid.sv \
	syn/formal/cbtm_stream_formal.sv \
	syn/formal/cbtm_stream_token_checker.sv syn/formal/cbtm_stream_bind.sv \
	syn/formal/cbtm_stream_formal_tb.sv

.PHONY: formal formal-faults formal-sim formal-wheel formal-group formal-group_return \
	formal-group_charge formal-desc_store formal-stream

# The six sby files run side by side, the longest first, and sby runs the
# tasks of one file side by side itself. The tasks of one file share its
# status database, so a file is never split over several sby runs.
formal:
	rm -rf $(FORMAL_DIR)
	mkdir -p $(FORMAL_DIR)
	$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target formal-group formal-group_return \
	  formal-wheel formal-group_charge formal-desc_store formal-stream formal-sim
	@for task in $(FORMAL_TASKS); do \
	  grep -q '^PASS' $(FORMAL_DIR)/$${task}/status 2>/dev/null \
	    || { echo "formal: $$task did not pass"; exit 1; }; \
	done

formal-wheel formal-group formal-group_return formal-group_charge formal-desc_store \
	formal-stream: formal-%:
	sby -f --prefix $(FORMAL_DIR)/$* syn/formal/cbtm_$*.sby

formal-sim:
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS) \
	  --Mdir $(FORMAL_DIR)/sim --top-module cbtm_stream_formal_tb $(FORMAL_SIM_SOURCES)
	$(FORMAL_DIR)/sim/Vcbtm_stream_formal_tb

# Planted faults on copies under $(FORMAL_DIR)/faults, each expected to fail its proof
formal-faults:
	syn/formal/run_faults.sh $(FORMAL_DIR)/faults
