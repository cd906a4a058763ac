# =============================================================================
# Makefile
# Lint, test, elaboration and model targets
# =============================================================================

SHELL := bash
BUILD ?= build

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include pnr/units.mk
include tools/equiv.mk

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------

TOP         := vhq_top
TOP_F       := rtl/vhq_top.f
BUILDS      := default nogates nostats
default_G   :=
nogates_G   := GATES_EN=0
nostats_G   := STATS_EN=0
reduced_G   := NUM_SUBS=128 NUM_HEAPS=2
tiny_G      := NUM_SUBS=4 NUM_HEAPS=1 HEAP_LEVELS=3
ELAB_BUILDS := $(BUILDS) reduced tiny

# Top-level tests run again on the builds without an optional unit, each as
# <test>_<build> with the build's parameters. doc/verification.rst says why
# the other tests are left to the default build.
TEST_BUILDS   := nogates nostats
nogates_TESTS := top_smoke top_regs_first_cycle top_stats_counters
nostats_TESTS := top_smoke top_regs_first_cycle top_stats_absent

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Each dv/<area>/tests*.mk adds names to TESTS and sets NAME_F, NAME_TOP,
# NAME_SEEDS and NAME_ARGS; ONLY=csel runs the tests whose names start with
# csel_. dv/known_failures.txt lists tests that fail today
# and are tracked in the known-issues list; they are run and reported but do
# not fail the target.

TESTS       :=
CI_TOP      :=
FIRST_TESTS :=
include $(sort $(wildcard dv/*/tests*.mk))

define BUILD_TEST
TESTS += $(1)_$(2)
$(1)_$(2)_F     := $$($(1)_F)
$(1)_$(2)_TOP   := $$($(1)_TOP)
$(1)_$(2)_SEEDS := $$($(1)_SEEDS)
$(1)_$(2)_ARGS  := $$(subst /$(1),/$(1)_$(2),$$($(1)_ARGS)) $$(addprefix -G,$$($(2)_G))
endef
$(foreach b,$(TEST_BUILDS),$(foreach t,$($(b)_TESTS),$(eval $(call BUILD_TEST,$(t),$(b)))))
ifdef ONLY
TESTS := $(filter $(addsuffix _%,$(ONLY)),$(TESTS))
endif
KNOWN_FAIL := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

# Top-level runs take the longest, so they start first, the longest of them
# (FIRST_TESTS, in the tests.mk files) ahead of the rest, and the short unit
# runs fill the cores behind them. CI runs the top-level tests in CI_TOP and
# leaves the others (LONG_TESTS) to make test-long, because together they
# would take the CI pass past its time limit; doc/verification.rst says
# which.
LONG_TESTS := $(filter-out $(CI_TOP),$(filter top_%,$(TESTS)))
CI_TESTS   := $(filter-out $(LONG_TESTS),$(TESTS))
TOP_FIRST  := $(filter $(FIRST_TESTS),$(CI_TESTS))
TOP_REST   := $(filter-out $(FIRST_TESTS),$(filter top_%,$(CI_TESTS)))
runs_of     = $(foreach t,$(1),$(foreach s,$($(t)_SEEDS),$(t).$(s)))
TOP_RUNS   := $(call runs_of,$(TOP_FIRST) $(TOP_REST))
UNIT_RUNS  := $(call runs_of,$(filter-out top_%,$(CI_TESTS)))
TEST_RUNS  := $(TOP_RUNS) $(UNIT_RUNS)
LONG_RUNS  := $(call runs_of,$(filter $(LONG_TESTS),$(TESTS)))

.PHONY: all ci lint lint-verilator lint-slang test test-unit test-top test-long elab formal mutants model clean \
        $(addprefix run-,$(TEST_RUNS) $(LONG_RUNS))

all: lint test elab

# CI runs in two passes so that the memory-heavy lint builds do not meet the
# top-level simulations: first lint, elaboration, proofs, unit tests and
# mutants, then the top-level tests. The longest proof (FORMAL_LONG) starts
# the second pass beside the top-level tests instead of holding up the first.
# Each pass takes the job slots of the calling make.
ci:
	@status=0; \
	$(MAKE) --no-print-directory MUTANT_JOBS=3 lint elab test-unit mutants \
	  $(addprefix formal-,$(filter-out $(FORMAL_LONG),$(SBY_RUNS))) || status=1; \
	$(MAKE) --no-print-directory $(addprefix formal-,$(filter $(FORMAL_LONG),$(SBY_RUNS))) \
	  test-top || status=1; \
	exit $$status

# Design modules of each testbench, started from random two-state values
DUT_tb_top            := vhq_top
DUT_tb_gate_top       := vhq_top
DUT_tb_qtab           := vhq_qtab
DUT_tb_csel           := vhq_csel
DUT_tb_dwrr           := vhq_dwrr
DUT_tb_heap           := vhq_heap
DUT_tb_heap_free      := vhq_heap_free
DUT_tb_port           := vhq_port
DUT_tb_gate           := vhq_gate
DUT_tb_shaper         := vhq_shaper
DUT_tb_stats          := vhq_stats vhq_rst_sync
DUT_tb_integ          := vhq_integ vhq_rst_sync
DUT_tb_integ_audit    := vhq_integ_audit vhq_ram_1r1w vhq_rst_sync
DUT_tb_integ_loc      := vhq_integ_loc vhq_rst_sync
DUT_tb_integ_walk     := vhq_integ_walk vhq_rst_sync
DUT_tb_head_mirror    := vhq_head_mirror vhq_rst_sync
DUT_tb_ram            := vhq_ram_1r1w vhq_rst_sync
DUT_tb_secded         := vhq_secded_enc vhq_secded_dec
DUT_tb_reconf         := vhq_head_merge vhq_mode_move vhq_mode_route vhq_reconf_bind
DUT_tb_regs           := vhq_csr vhq_errlog vhq_ind_route vhq_reconf

$(addprefix run-,$(TEST_RUNS) $(LONG_RUNS)): run-%:
	@t=$(basename $*); s=$(subst .,,$(suffix $*)); \
	mkdir -p $(BUILD)/test; start=$$(date +%s); \
	r=$$(SIM_DUT="$(DUT_$($(basename $*)_TOP))" $(SIM_RUN) $(BUILD)/test/$*.log $($(basename $*)_F) $($(basename $*)_TOP) $$s $(patsubst +outdir=%,+outdir=%.$$s,$($(basename $*)_ARGS))); \
	echo "$$r" > $(BUILD)/test/$*.result; printf '%-40s %-30s %6d s\n' "$*" "$$r" $$(( $$(date +%s) - start ))

# Grades a list of runs against dv/known_failures.txt.
define GRADE_RUNS
	@fail=0; for r in $(1); do \
	  t=$${r%.*}; res=$$(cat $(BUILD)/test/$$r.result 2>/dev/null || echo "FAIL (no result)"); \
	  known=0; for k in $(KNOWN_FAIL); do [ "$$k" = "$$t" ] && known=1; done; \
	  case "$$res" in PASS*) [ $$known = 1 ] && echo "known failure passed: $$r";; \
	    *) if [ $$known = 1 ]; then echo "known failure: $$r"; else echo "FAILED: $$r"; fail=1; fi;; esac; \
	done; \
	echo "$(words $(1)) test runs"; exit $$fail
endef

test: $(addprefix run-,$(TEST_RUNS))
	$(call GRADE_RUNS,$(TEST_RUNS))

test-unit: $(addprefix run-,$(UNIT_RUNS))
	$(call GRADE_RUNS,$(UNIT_RUNS))

test-top: $(addprefix run-,$(TOP_RUNS))
	$(call GRADE_RUNS,$(TOP_RUNS))

test-long: $(addprefix run-,$(LONG_RUNS))
	$(call GRADE_RUNS,$(LONG_RUNS))

# Runs a check command quietly, prints its verdict and wall time, and on a
# failure shows the tail of its log: $(call TIMED_CHECK,label,command,log,lines)
define TIMED_CHECK
	@start=$$(date +%s); \
	if $(2); \
	then printf '%-40s PASS %6d s\n' "$(1)" $$(( $$(date +%s) - start )); \
	else printf '%-40s FAIL\n' "$(1)"; tail -$(4) $(3); exit 1; fi
endef

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

VLT_FLAGS := --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt

lint: lint-verilator lint-slang

# One target per build, so that the builds lint side by side.
LINT_VLT   := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))

.PHONY: $(LINT_VLT) $(LINT_SLANG)

lint-verilator: $(LINT_VLT)

lint-slang: $(LINT_SLANG)

$(LINT_VLT): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	$(call TIMED_CHECK,verilator -Wall: $*,verilator $(VLT_FLAGS) $(addprefix -G,$($*_G)) -f $(TOP_F) > $(BUILD)/lint/verilator-$*.log 2>&1,$(BUILD)/lint/verilator-$*.log,30)

$(LINT_SLANG): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	$(call TIMED_CHECK,slang: $*,slang --top $(TOP) --quiet $(addprefix -G ,$($*_G)) -f $(TOP_F) > $(BUILD)/lint/slang-$*.log 2>&1,$(BUILD)/lint/slang-$*.log,30)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

# Synthesis reads the macros as black boxes, so their simulation models leave
# the file list here.
ELAB_TARGETS := $(addprefix elab-,$(ELAB_BUILDS))

.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

$(BUILD)/elab/rtl.f: $(TOP_F)
	@mkdir -p $(BUILD)/elab
	@grep -v 'vhq_macros.f' $(TOP_F) > $@

$(ELAB_TARGETS): elab-%: $(BUILD)/elab/rtl.f
	$(call TIMED_CHECK,elab: $*,$(call ELAB_RUN,$(BUILD)/elab/$*.log,$(BUILD)/elab/rtl.f,$(TOP),$($*_G)),$(BUILD)/elab/$*.log,20)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Every formal/<area>/*.sby runs in its own folder. Only a proof that ends in
# PASS passes; a failure, an error or an undecided proof fails the target.

SBY_FILES   := $(sort $(wildcard formal/*/*.sby))
FORMAL_LONG := dwrr/dwrr_progress
SBY_PASSED  := 'DONE (PASS'
SBY_RUNS    := $(patsubst formal/%.sby,%,$(SBY_FILES))

.PHONY: $(addprefix formal-,$(SBY_RUNS))

$(addprefix formal-,$(SBY_RUNS)): formal-%:
	@mkdir -p $(BUILD)/formal/$(dir $*)
	$(call TIMED_CHECK,$*,sby -f -d $(abspath $(BUILD))/formal/$* formal/$*.sby > $(BUILD)/formal/$*.log 2>&1 && grep -q $(SBY_PASSED) $(BUILD)/formal/$*.log,$(BUILD)/formal/$*.log,5)

formal: $(addprefix formal-,$(SBY_RUNS))
	@if [ -z "$(SBY_RUNS)" ]; then echo "formal: no proof has landed yet"; exit 1; fi
	@echo "$(words $(SBY_RUNS)) proofs passed"

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Units whose own tests pass; their rows of dv/mutants/mutants.tsv run in CI.

MUTANT_UNITS ?= ram csel dwrr regs port qtab heap gate shaper integ stats reconf

mutants:
	@if [ -n "$(strip $(MUTANT_UNITS))" ]; then dv/mutants/run.sh $(MUTANT_UNITS); \
	else echo "mutants: no unit has joined yet"; fi

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# The top-level testbench is built by Verilator with line coverage, whose
# points also take each arm of every if and case, and the default build's
# top-level tests run on it at their first seed. A run that does not finish
# fails the target, and so does a figure below the specification's 90 %.
# Whether a test's checks pass is left to the simulator's own runs (make
# test), so a run that finishes with failed checks still counts.
# dv/coverage/exclusions.txt gives each excluded line and its reason.
#
# The model is compiled at -O0, because the testbench's timed tasks give some
# 300 MB of C++ that the optimizer takes hours over. --x-initial-edge lets the
# reset at time zero reach the asynchronous flops, as it does in four states.

COV_DIR        := $(BUILD)/coverage
COV_BIN        := $(COV_DIR)/obj/tb_top_cov
COV_TARGET     := 90
COV_WALL       ?= 1800
COV_FLAGS      := --binary --timing --assert --coverage-line --x-assign unique --x-initial unique \
                  --x-initial-edge -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --output-groups 0 \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COVERAGE_TESTS ?= $(foreach t,$(filter top_%,$(TESTS)),$(if $(findstring -G,$($(t)_ARGS)),,$(t)))
COV_RUNS       := $(addprefix cov-run-,$(COVERAGE_TESTS))

.PHONY: coverage $(COV_RUNS)

$(COV_BIN): $(wildcard rtl/*.sv rtl/*.f rtl/chk/*.sv rtl/macros/*.sv dv/top/*.sv dv/top/*.svh dv/top/*.f)
	@mkdir -p $(COV_DIR)
	@echo "coverage: building the top-level testbench"
	@verilator $(COV_FLAGS) --top-module tb_top -f dv/top/tb_top.f --Mdir $(COV_DIR)/obj \
	  --build-jobs 2 -o tb_top_cov > $(COV_DIR)/build.log 2>&1 || { tail -20 $(COV_DIR)/build.log; exit 1; }

$(COV_RUNS): cov-run-%: $(COV_BIN)
	@log=$(COV_DIR)/$*.log; rm -f $(COV_DIR)/$*.dat; \
	timeout $(COV_WALL) $(COV_BIN) +verilator+seed+$(firstword $($*_SEEDS)) +verilator+rand+reset+2 \
	  +verilator+error+limit+100000 +verilator+coverage+file+$(COV_DIR)/$*.dat $($*_ARGS) > $$log 2>&1; \
	rc=$$?; \
	if [ ! -s $(COV_DIR)/$*.dat ]; then r="INCOMPLETE (no coverage written, exit $$rc)"; \
	elif [ $$rc != 0 ]; then r="INCOMPLETE (exit $$rc)"; \
	elif grep -q 'TEST PASSED' $$log; then r="complete, checks passed"; \
	elif grep -q 'TEST FAILED' $$log; then r="complete, checks failed"; \
	else r="INCOMPLETE (no verdict)"; fi; \
	echo "$$r" > $(COV_DIR)/$*.result; printf '%-40s %s\n' "$*" "$$r"

coverage: $(COV_RUNS)
	@fail=0; for t in $(COVERAGE_TESTS); do r=$$(cat $(COV_DIR)/$$t.result 2>/dev/null); \
	  case "$$r" in complete*) ;; *) echo "coverage: $$t did not complete"; fail=1;; esac; \
	done; exit $$fail
	@verilator_coverage --write-info $(COV_DIR)/merged.info \
	  $(addprefix $(COV_DIR)/,$(addsuffix .dat,$(COVERAGE_TESTS))) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }
	@python3 dv/coverage/report.py $(COV_DIR)/merged.info --exclude dv/coverage/exclusions.txt \
	  --target $(COV_TARGET) --uncovered $(COV_DIR)/uncovered.txt

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each unit of vhq_top is synthesized at the reduced size and placed and
# routed by the stock OpenROAD flow scripts from pnr/config.mk and the
# block's SDC, in $(BUILD)/pnr/<unit>/. pnr/check.tcl reads the final
# database at both corners and pnr/grade.sh grades it. A unit passes with
# every net routed, no router DRC violation, and setup and hold slack of
# zero or more at WC and BC. make pnr lays out every unit one after another,
# then runs equivalence checking of each routed netlist (equiv-<unit>) and
# the netlist simulation of the top (netsim), writes
# $(BUILD)/pnr/summary.txt, and fails if any step failed.

PNR_CONFIG  := $(abspath pnr/config.mk)
PNR_FLOW     = env MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(1) OPENROAD_EXE=$(PNR_OPENROAD) \
               NUM_CORES=$(PNR_THREADS) PNR_TOP=$(2) PNR_NETLIST=$(1)/synth/$(2).v \
               PNR_SDC=$(abspath $(SYNTH_SDC))
PNR_HEADER  := $(shell printf '%-14s %8s %10s %8s %8s %8s %8s %5s %8s %7s %6s %s' unit cells \
               area_um2 setup_WC setup_BC hold_WC hold_BC drc unrouted time_s mem_GB result)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" -a -x "$(PNR_OPENROAD)" || { echo "pnr: the flow scripts or the router are missing"; exit 1; }
	@dir=$(abspath $(BUILD))/pnr/$*; top=$($*_PNR_TOP); results=$$dir/results/asap7/$$top/base; \
	rm -rf $$dir; mkdir -p $$dir/synth $$results; \
	echo "pnr: $* synthesis ($(or $($*_PNR_PARAMS),default parameters))"; \
	start=$$(date +%s); \
	$(call PNR_SYN_RUN,$$top,$$dir/synth,$($*_PNR_PARAMS)) || { tail -20 $$dir/synth/synth.log; echo "pnr: $* synthesis failed"; }; \
	cp $$dir/synth/$$top.v $$results/1_2_yosys.v && cp $(SYNTH_SDC) $$results/1_2_yosys.sdc \
	  || echo "pnr: $* has no netlist"; \
	echo "pnr: $* layout"; \
	/usr/bin/time -f '%e %M' -o $$dir/flow_time.txt \
	  $(call PNR_FLOW,$$dir,$$top) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish \
	  > $$dir/flow.log 2>&1 || { tail -20 $$dir/flow.log; echo "pnr: $* layout failed"; }; \
	if [ -f $$results/6_final.odb ]; then \
	  $(call PNR_FLOW,$$dir,$$top) run RUN_SCRIPT=$(abspath pnr/check.tcl) > $$dir/check.log 2>&1; \
	fi; \
	echo "$$(( $$(date +%s) - start )) $$(awk '{print $$2}' $$dir/flow_time.txt 2>/dev/null | tail -1)" > $$dir/time.txt; \
	echo "$(PNR_HEADER)"; \
	pnr/grade.sh $* $$dir/reports/asap7/$$top/base/pnr_check.txt $$dir/time.txt | tee $$dir/summary.txt \
	  | grep -q 'PASS$$'; status=$$?; cat $$dir/summary.txt; exit $$status

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory equiv-$$unit || status=1; done; \
	$(MAKE) --no-print-directory netsim || status=1; \
	{ echo "$(PNR_HEADER)"; for unit in $(PNR_UNITS); do \
	    cat $(BUILD)/pnr/$$unit/summary.txt 2>/dev/null || printf '%-14s no result\n' $$unit; \
	  done; } > $(BUILD)/pnr/summary.txt; \
	cat $(BUILD)/pnr/summary.txt; exit $$status

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
