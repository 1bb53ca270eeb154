# Camelback-TM build, lint, elaboration and tests.

SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
TOP := cbtm_top
BUILDS := default reduced
FILELIST_default := rtl/cbtm.f
FILELIST_reduced := rtl/cbtm_reduced.f
RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.vlt')

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# Options for every Verilator test build
VERILATOR_TEST_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS) rtl/lint/verilator.vlt

TESTS :=

.PHONY: all ci lint elab test synth list-tests clean

all: lint elab test

# The continuous integration run, in this order
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) formal
	$(MAKE) mutants

# LINT
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(FILELIST_$*) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f $(FILELIST_$*) -f rtl/cbtm_chk.f --top-module $(TOP)

lint-slang-%:
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(FILELIST_$*) --top $(TOP)
	$(SLANG) --quiet -Weverything -Werror $(SLANG_WAIVERS) -f $(FILELIST_$*) -f rtl/cbtm_chk.f --top $(TOP)

# Waivers, each with its reason:
#   unused-def: the checkers are bound, never instantiated, so slang sees them as unused definitions
#   unused-package-parameter: package constants are shared by all units and not every build uses each one
#   case-enum-explicit: a case over an enum may leave the remaining values to its default branch
SLANG_WAIVERS := -Wno-unused-def -Wno-unused-package-parameter -Wno-case-enum-explicit

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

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
# class heap and the group timer wheel is synthesized by its own Yosys
# process, and the stitched netlist is timed as a whole.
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
SYNTH_SECTIONS := 'CHECK SETUP' 'TNS AND WNS' 'BLOCK BOUNDARIES' 'SUMMARY' 'BLOCK SUMMARY' 'END'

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

# MUTANTS
# One-line faults from dv/mutants/mutants.tsv, each run on its own copy under build/mutants.
.PHONY: mutants
mutants:
	scripts/run_mutants

# FORMAL
# Every task must end in PASS. sby exits non-zero on FAIL, UNKNOWN, TIMEOUT
# and ERROR, and the status files are counted so that a task that never ran
# also fails.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TASKS := stream_fifo4 stream_fifo3 stream_skid desc_store_bmc wheel_bmc
FORMAL_SIM_SOURCES := rtl/cbtm_fifo.sv rtl/cbtm_skid.sv syn/formal/cbtm_stream_formal.sv \
	syn/formal/cbtm_stream_token_checker.sv syn/formal/cbtm_stream_bind.sv \
	syn/formal/cbtm_stream_formal_tb.sv

.PHONY: formal formal-faults

formal:
	rm -rf $(FORMAL_DIR)
	mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/stream syn/formal/cbtm_stream.sby
	sby -f --prefix $(FORMAL_DIR)/desc_store syn/formal/cbtm_desc_store.sby
	sby -f --prefix $(FORMAL_DIR)/wheel syn/formal/cbtm_wheel.sby
	@for task in $(FORMAL_TASKS); do \
	  grep -q '^PASS' $(FORMAL_DIR)/$${task}/status 2>/dev/null \
	    || { echo "formal: $$task did not pass"; exit 1; }; \
	done
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS) \
	  --Mdir $(FORMAL_DIR)/sim --top-module cbtm_stream_formal_tb $(FORMAL_SIM_SOURCES)
	$(FORMAL_DIR)/sim/Vcbtm_stream_formal_tb

# Planted faults on copies under $(FORMAL_DIR)/faults, each expected to fail its proof
formal-faults:
	syn/formal/run_faults.sh $(FORMAL_DIR)/faults
