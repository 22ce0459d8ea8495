# Boneset-QEC lint, test, elaboration, mutant and synthesis targets

SHELL := bash
B := build
BUILDS := default no_predecode no_erasure no_stats
TOP := bsq_decoder
JOBS ?= 2
LONG ?= 0
ifeq ($(LONG),1)
TEST_TIMEOUT ?= 7200
endif
TEST_TIMEOUT ?= 300

# C++ optimization of the simulation models. A unit test runs for seconds,
# so -O0 costs less than the compile it saves. A top-level model compiles
# at -O1 in about 60% of the CPU time of -O2 and runs within 15% of it.
UNIT_OPT ?= -O0
TOP_OPT ?= -O1

# The window controller testbench takes 39 CPU seconds at -O0 and 4 at -O1
UNIT_OPT_window_ctrl ?= -O1
# The erasure rate run takes 104 CPU seconds at -O0 and 9 at -O1
UNIT_OPT_model_erasure_rate ?= -O1
# The lone-defect sweeps take about a minute each at -O0
UNIT_OPT_model_lone_defect ?= -O1
UNIT_OPT_model_lone_defect_no_predecode ?= -O1
export TEST_TIMEOUT

# Wall and CPU seconds of every model build, compile, test and check
export TIME_LOG ?= $(CURDIR)/$(B)/times.log

# Models share the Verilator runtime objects, and a mutant model most of
# its unit's objects, through ccache
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/$(B)/ccache
endif

RTL_SV := $(wildcard rtl/*.sv)
RTL_F := $(wildcard rtl/*.f)
DV_SRC := $(shell find -L dv -path dv/gate -prune -o -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) -print 2>/dev/null)
DV_INCLUDES := $(filter %.svh,$(DV_SRC))

.PHONY: all lint test elab checks mutants formal coverage coverage-exclusions synth pnr clean
.SECONDARY:
.PHONY: lint-results test-results elab-results mutant-results

all: lint test elab

# Lint

LINT_DIR := $(B)/lint/results
LINT_CHECKS := filelist header \
	$(foreach b,$(BUILDS),verilator_$(b) synthesis_$(b) slang_$(b))

lint:
	rm -rf $(LINT_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) lint-results
	scripts/summary.sh $(LINT_DIR)

lint-results: $(addprefix $(LINT_DIR)/,$(addsuffix .result,$(LINT_CHECKS)))

# Every rtl/*.sv must be in the file list, the package first
$(LINT_DIR)/filelist.result:
	scripts/check.sh $@ bash -c 'head -n 1 rtl/bsq_files.f | grep -qx rtl/bsq_pkg.sv && \
		diff <(sort rtl/bsq_files.f) <(ls rtl/*.sv | sort)'

$(LINT_DIR)/header.result:
	scripts/check.sh $@ gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/bsq_regs.h

$(LINT_DIR)/verilator_%.result:
	scripts/check.sh $@ verilator --lint-only -Wall --top-module $(TOP) \
		lint/verilator.vlt lint/verilator_sva.vlt -f rtl/bsq_$*.f

# Without the assertions, so the reset waiver for them is not needed
$(LINT_DIR)/synthesis_%.result:
	scripts/check.sh $@ verilator --lint-only -Wall --top-module $(TOP) +define+SYNTHESIS \
		lint/verilator.vlt -f rtl/bsq_$*.f

$(LINT_DIR)/slang_%.result:
	scripts/check.sh $@ slang -Werror --top $(TOP) -f rtl/bsq_$*.f

# Tests

TEST_DIR := $(B)/test/results
TEST_LIST := dv/tests/tests.list
UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_RESULTS := $(foreach u,$(UNITS),$(TEST_DIR)/unit_$(u).result)

TOP_RESULTS :=
TEST_LIST_BAD :=
ifneq ($(wildcard $(TEST_LIST)),)
$(shell mkdir -p $(B)/test && awk -v B=$(B) -v LONG=$(LONG) -f scripts/tests_mk.awk $(TEST_LIST) > $(B)/test/tests.mk)
include $(B)/test/tests.mk
endif

test:
	rm -rf $(TEST_DIR)
	mkdir -p $(TEST_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) test-results
	scripts/summary.sh $(TEST_DIR)

# Top-level tests first, so the long default model build starts first
test-results: $(TEST_DIR)/tests_list.result $(TOP_RESULTS) $(UNIT_RESULTS)

# A missing or unreadable test list fails, and so does a known-failure
# entry that is unreadable, pins nothing or names no test
$(TEST_DIR)/tests_list.result:
	scripts/check.sh $@ bash -c 'test -f $(TEST_LIST) && test -z "$(TEST_LIST_BAD)" || \
		{ echo "missing $(TEST_LIST) or bad lines:$(TEST_LIST_BAD)"; exit 1; }; \
		scripts/known_failures.py check'

# A unit model depends only on the files its list names
.SECONDEXPANSION:
$(B)/test/unit_%/build.done: dv/unit/%/tb.f $$(wildcard $$(shell cat dv/unit/$$*/tb.f)) $(DV_INCLUDES)
	+OPT=$(or $(UNIT_OPT_$*),$(UNIT_OPT)) scripts/vl_build.sh $(@D) -f dv/unit/$*/tb.f

$(TEST_DIR)/unit_%.result: $(B)/test/unit_%/build.done
	scripts/run_test.sh $@ $(<D)

$(B)/test/top_%/build.done: $(RTL_SV) $(RTL_F) $(DV_SRC)
	+OPT=$(TOP_OPT) scripts/vl_build.sh $(@D) --top-module tb_top -f rtl/bsq_$*.f -f dv/tb/tb.f

# Elaboration

ELAB_DIR := $(B)/elab/results

elab:
	rm -rf $(ELAB_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) elab-results
	scripts/summary.sh $(ELAB_DIR)

elab-results: $(foreach b,$(BUILDS),$(ELAB_DIR)/elab_$(b).result)

$(ELAB_DIR)/elab_%.result:
	scripts/check.sh $@ scripts/elab.sh $* $(B)/elab

# Mutants

MUTANT_DIR := $(B)/mutants/results
MUTANT_ROWS := $(shell awk -F'\t' 'substr($$0, 1, 1) != "\#" && ($$10 == "yes" || $$10 == "known") \
	{ print $$1 ":" $$9 }' dv/mutants/mutants.tsv 2>/dev/null)
MUTANT_RESULTS := $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/mutant_$(firstword $(subst :, ,$(row))).result)

mutants:
	rm -rf $(B)/mutants
	mkdir -p $(MUTANT_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) mutant-results
	scripts/summary.sh $(MUTANT_DIR)

mutant-results: $(MUTANT_DIR)/mutant_table.result $(MUTANT_RESULTS)

$(MUTANT_DIR)/mutant_table.result:
	scripts/check.sh $@ scripts/mutants.sh check

# A row waits for its test to pass on the unchanged design, so its model
# then compiles mostly from that model's objects in ccache
define mutant_rule
$(MUTANT_DIR)/mutant_$(1).result: $(filter $(TEST_DIR)/$(2).result,$(UNIT_RESULTS) $(TOP_RESULTS))
	+scripts/mutants.sh run $(B) $(1)
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(firstword $(subst :, ,$(row))),$(lastword $(subst :, ,$(row))))))

# Every CI check in one make, so the short ones fill the gaps between the
# long ones. The default model and the slowest tests come first, because
# they make up the longest chain. Each folder is then summed up on its own.
SLOW_TESTS := top_latency_short top_throughput_short top_accuracy_short top_accuracy_short_no_predecode \
	top_erasure_gain_d17_short top_erasure_flag_all top_random_envelope top_random_d17
SLOW_FIRST := $(B)/test/top_default/build.done \
	$(foreach test,$(SLOW_TESTS),$(filter $(TEST_DIR)/$(test).result,$(TOP_RESULTS) $(UNIT_RESULTS)))

CHECK_RESULTS := $(addprefix $(LINT_DIR)/,$(addsuffix .result,$(LINT_CHECKS))) $(TEST_DIR)/tests_list.result \
	$(TOP_RESULTS) $(UNIT_RESULTS) $(foreach b,$(BUILDS),$(ELAB_DIR)/elab_$(b).result) \
	$(MUTANT_DIR)/mutant_table.result $(MUTANT_RESULTS)

# A check whose rule stopped before it wrote a result fails
checks:
	rm -rf $(LINT_DIR) $(TEST_DIR) $(ELAB_DIR) $(B)/mutants
	mkdir -p $(TEST_DIR) $(MUTANT_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) -k $(SLOW_FIRST) mutant-results test-results lint-results elab-results; \
	status=$$?; \
	for result in $(CHECK_RESULTS); do \
		[ -f $$result ] || echo "FAIL $$(basename $$result .result): no result, see the make log" >$$result; \
	done; \
	exit $$status

# Unbounded proofs and a bounded check of the cluster table, outside CI
# because they take about ten minutes

formal:
	formal/run.sh

# Line, toggle and functional coverage of the default build's top-level
# tests, outside CI because the coverage model runs the whole list again

coverage:
	scripts/coverage.sh $(B)/coverage $(JOBS)

# The exclusion rows against the present source, in a second
coverage-exclusions:
	scripts/coverage_exclusions.py dv/coverage/exclusions.tsv

# Synthesis and layout

# The flow's own make runs one step at a time, with no -j or -k passed
# down, because its steps are not written for a parallel make.
#
# make synth runs the flow's own synthesis of one build (BUILD) or of one
# module of the default build as the top (UNIT), times it at the slow
# corner before placement and prints cells, SRAM and slack.
BUILD ?= default
UNIT ?=
NUM_CORES ?= 2
SYNTH_DIR = $(B)/synth/$(or $(UNIT),$(BUILD))
SYNTH_REPORTS = $(SYNTH_DIR)/reports/asap7/boneset_qec/base
FLOW = $(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	BSQ_BUILD=$(BUILD) BSQ_TOP=$(or $(UNIT),$(TOP)) NUM_CORES=$(NUM_CORES)

synth:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	test -f rtl/bsq_$(BUILD).f || { echo "no build $(BUILD)"; exit 1; }
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(FLOW) WORK_HOME=$(abspath $(SYNTH_DIR)) synth > $(SYNTH_DIR)/synth.log 2>&1 || \
		{ tail -n 30 $(SYNTH_DIR)/synth.log; echo "FAIL synthesis, see $(SYNTH_DIR)/synth.log"; exit 1; }
	$(FLOW) WORK_HOME=$(abspath $(SYNTH_DIR)) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
		RUN_LOG_NAME_STEM=synth_timing > $(SYNTH_DIR)/timing.log 2>&1 || \
		{ tail -n 30 $(SYNTH_DIR)/timing.log; echo "FAIL timing, see $(SYNTH_DIR)/timing.log"; exit 1; }
	set -o pipefail; scripts/synth_report.py $(SYNTH_REPORTS) \
		$(if $(UNIT),,--budget syn/budget.tsv $(if $(filter default,$(BUILD)),--require-all)) | \
		tee $(SYNTH_DIR)/summary.txt

# make pnr lays out the default build unit by unit, because the block is
# past the 40,000 cells within which it would be laid out whole. Every
# module that the top instantiates is laid out alone as the top, with the
# same config and constraints, through the whole flow, and its routed layout
# is timed at both corners with its extracted parasitics. The synthesized
# netlist of the whole block runs the netlist test beside them. Each unit writes a
# PASS or the reason it failed to its result.txt, and the summary fails
# unless every unit and the netlist test passed. The largest units come
# first, so they start before the short ones.
PNR_UNITS ?= bsq_growth_engine bsq_vertex_plane bsq_ingress bsq_peeler bsq_window_ctrl \
	bsq_uf_table bsq_window_store bsq_predecoder bsq_frame_acc bsq_regs bsq_defect_extractor \
	bsq_basis_sched bsq_plane_port bsq_reset_sync
PNR_JOBS ?= 4
PNR_DIR = $(B)/pnr
PNR_FLOW = $(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	BSQ_BUILD=default NUM_CORES=$(NUM_CORES)

pnr:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) NETLIST_DIR=$(PNR_DIR)/netlist \
		$(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/result.txt) $(PNR_DIR)/netlist/result.txt; \
	set -o pipefail; scripts/pnr_report.py summary $(PNR_DIR) $(PNR_UNITS) \
		--checks $(PNR_DIR)/netlist/result.txt | tee $(PNR_DIR)/summary.txt

$(PNR_DIR)/%/result.txt:
	rm -rf $(@D)
	mkdir -p $(@D)
	$(PNR_FLOW) BSQ_TOP=$* WORK_HOME=$(abspath $(@D)) > $(@D)/flow.log 2>&1 || \
		{ echo "FAIL layout, see $(@D)/flow.log: $$(grep -m1 -E '\[ERROR|Error:' $(@D)/flow.log)" > $@; \
		cat $@; exit 1; }
	$(PNR_FLOW) BSQ_TOP=$* WORK_HOME=$(abspath $(@D)) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl \
		RUN_LOG_NAME_STEM=pnr_timing > $(@D)/timing.log 2>&1 || \
		{ echo "FAIL timing, see $(@D)/timing.log" > $@; cat $@; exit 1; }
	scripts/pnr_report.py unit $* $(@D) $(@D)/figures.json > $(@D)/report.txt; \
		status=$$?; tail -n 1 $(@D)/report.txt > $@; echo "$*: $$(cat $@)"; exit $$status

# Netlist test

# make netlist synthesizes the default build with the flow, records the
# netlist line of the test list on the RTL model (+TRACE) and replays it on
# the netlist in Icarus from unknown flops and SRAM (dv/gate). It prints
# result.txt and fails unless that says PASS.
NETLIST_DIR ?= $(B)/netlist
NETLIST_VERILOG = $(NETLIST_DIR)/synth/results/asap7/boneset_qec/base/1_2_yosys.v

.PHONY: netlist

netlist:
	rm -rf $(NETLIST_DIR)
	-$(MAKE) --no-print-directory -j$(JOBS) $(NETLIST_DIR)/result.txt
	@cat $(NETLIST_DIR)/result.txt 2>/dev/null || echo "FAIL netlist: no result, see the make log"
	@grep -qx PASS $(NETLIST_DIR)/result.txt

# A later BSQ_BUILD or BSQ_TOP on the command line overrides the one in FLOW
$(NETLIST_DIR)/result.txt: $(B)/test/top_default/build.done
	mkdir -p $(NETLIST_DIR)/synth
	if [ -z "$(FLOW_HOME)" ]; then \
		echo "FAIL FLOW_HOME is not set" >$@; \
	elif ! $(FLOW) BSQ_BUILD=default BSQ_TOP=$(TOP) WORK_HOME=$(abspath $(NETLIST_DIR)/synth) synth \
		>$(NETLIST_DIR)/synth.log 2>&1; then \
		echo "FAIL synthesis, see $(NETLIST_DIR)/synth.log" >$@; \
	else \
		scripts/netlist.sh $(NETLIST_DIR) $(NETLIST_VERILOG) $(B)/test/top_default; \
	fi

clean:
	rm -rf $(B)
