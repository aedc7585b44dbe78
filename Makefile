# sandflat-jf build and checks
#
# make ci                       lint test elab mutants coverage formal, the checks of CI
# make test-long                the long tests of dv/tests/tests_long.txt, outside CI
# make synth [TOP=sfj_merge]    whole-instance (or whole-merger) synthesis and timing
# make gatesim [TOP=sfj_merge]  one test on the synthesized netlist, from X
# make pnr [PNR_UNITS=...]      unit-by-unit layout and equivalence
# The tool commands behind elab, synth, gatesim, pnr and the four-state simulator are
# in tools/tools.mk, and tools/README.rst says which tool runs each step.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD := build
TOP := sfj_top
TOP_FILELIST := rtl/$(TOP).f
UNITS := sfj_rx sfj_ttc sfj_cond sfj_sat sfj_lbuf sfj_win sfj_pu sfj_lmax sfj_cal sfj_sort_compact sfj_sort_merge sfj_tx sfj_mht sfj_csr sfj_clu_win sfj_clu_max sfj_clu_sort sfj_clu_tx
# The merger is a top level of its own, linted whole and unit by unit
MERGE_UNITS := sfj_merge sfj_merge_rx sfj_merge_sort sfj_merge_sum sfj_merge_tx sfj_merge_csr
UNITS += $(MERGE_UNITS)
UNIT_FILELISTS := $(wildcard $(addprefix rtl/,$(addsuffix .f,$(UNITS))))
LINT_BUILDS := $(patsubst rtl/%.f,%,$(wildcard $(TOP_FILELIST)) $(UNIT_FILELISTS))
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f
# Verilator lints and converts on jemalloc where it is installed (Debian's
# libjemalloc2). On the C library's allocator the lint builds took 1.7 times
# the CPU time, with the same messages.
VERILATOR_MALLOC ?= $(firstword $(wildcard /usr/lib/x86_64-linux-gnu/libjemalloc.so.2 /usr/lib/*/libjemalloc.so.2 /usr/local/lib/libjemalloc.so.2))
# Simulation models of the RAM macros, read as libraries by lint and elab
MACRO_MODELS := $(wildcard dv/macros/*.v)
JOBS ?= $(shell nproc)
PYTHON ?= python3

# Memory budget
# The check lanes of CI run side by side, and their largest steps together
# need more memory than the host has, so each large step reserves its
# expected peak from one ledger first (scripts/memory_budget.py). The budget
# leaves 10% of the host's memory to the rest of the system.
MEMORY_LEDGER ?= $(abspath $(BUILD))/memory.ledger
MEMORY_BUDGET ?= $(shell awk '/^MemTotal/ {printf "%.1f", $$2 / 1048576 * 0.90}' /proc/meminfo)
export SFJ_MEMORY_LEDGER := $(MEMORY_LEDGER)
export SFJ_MEMORY_BUDGET := $(MEMORY_BUDGET)
RESERVE := $(PYTHON) scripts/memory_budget.py
# Peak memory in GB of the Verilator lint of a build, measured alone and
# rounded up (sfj_top 5.8 GB, sfj_clu_max 3.4 GB, the rest at most 1.1 GB);
# slang took at most 0.8 GB
LINT_MEMORY_sfj_top := 6.5
LINT_MEMORY_sfj_clu_max := 4
LINT_MEMORY_DEFAULT := 1.5
SLANG_MEMORY := 1
lint_memory = $(or $(LINT_MEMORY_$(1)),$(LINT_MEMORY_DEFAULT))

.PHONY: print-memory-budget
print-memory-budget:
	@echo $(MEMORY_BUDGET)

include tools/tools.mk

.PHONY: help ci lint lint-format lint-assertions test test-long accuracy coverage formal mutants mutants-draw synth pnr clean

help:
	@echo "targets: lint test test-long elab mutants coverage formal synth gatesim pnr accuracy mutants-draw clean"
	@echo "CI runs: make lint test elab mutants coverage formal"
	@echo "test-long runs the full-count tests of dv/tests/tests_long.txt, which CI leaves out"

ci: lint test elab mutants coverage formal

# Lint
# Each shipped build is read by Verilator and by slang. A unit's top is the
# module named like its file list, where there is one.
lint: $(addprefix lint-,$(LINT_BUILDS)) lint-format lint-assertions
	@test -n "$(LINT_BUILDS)" || { echo "lint: no file list in rtl/"; exit 1; }
	@echo "lint: $(words $(LINT_BUILDS)) builds clean: $(LINT_BUILDS)"

# Formatting
# Every RTL and checker file must be as Verible formats it with its default
# settings, which the project keeps, so no flags file is needed. A file is
# compared with the formatter's output, because its verify option passes a
# file that it cannot parse.
FORMAT_FILES := $(sort $(shell find rtl -name '*.v' -o -name '*.sv'))

lint-format:
	@test -n "$(FORMAT_FILES)" || { echo "lint: no RTL files to check the format of"; exit 1; }
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format is not on PATH"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for file in $(FORMAT_FILES); do \
		if ! verible-verilog-format --failsafe_success=false "$$file" > $(BUILD)/lint/format.v 2> $(BUILD)/lint/format.log; then \
			cat $(BUILD)/lint/format.log; echo "lint: the formatter cannot read $$file"; status=1; \
		elif ! cmp -s $(BUILD)/lint/format.v "$$file"; then \
			echo "lint: $$file is not formatted (verible-verilog-format --inplace $$file)"; status=1; \
		fi; \
	done; \
	test $$status -eq 0 && echo "lint: $(words $(FORMAT_FILES)) RTL and checker files formatted"; \
	exit $$status

# Checker assertions
# Every assertion of a bound checker must count its failure for the
# testbench verdict through sfj_chk_pkg, so that a failed assertion fails
# the test whatever the simulator does with it.
CHECKER_FILES := $(sort $(wildcard rtl/chk/*.sv))

lint-assertions:
	@$(PYTHON) scripts/check_assertions.py $(filter-out rtl/chk/sfj_chk_pkg.sv,$(CHECKER_FILES))

lint-%: rtl/%.f $(VERILATOR_WAIVERS) $(SLANG_WAIVERS)
	@mkdir -p $(BUILD)/lint
	@files=$$(sed -e 's://.*$$::' -e 's:#.*$$::' $< | tr -s ' \t' '\n\n' | grep -v '^[-+]' | grep . || true); \
	if grep -qsE '^\s*module\s+$*\b' $$files; then top="$*"; else top=""; fi; \
	models=""; \
	for model in $(MACRO_MODELS); do \
		if grep -qsw "$$(basename $$model .v)" $$files; then models="$$models -v $$model"; fi; \
	done; \
	echo "lint: $* (top $${top:-found by the tools})"; \
	$(if $(VERILATOR_MALLOC),,echo "lint: jemalloc not found, so Verilator runs on the C library's allocator and takes longer";) \
	status=0; \
	$(RESERVE) $(call lint_memory,$*) "Verilator lint of $*" -- \
		$(if $(VERILATOR_MALLOC),env LD_PRELOAD=$(VERILATOR_MALLOC) )verilator --lint-only -Wall $(VERILATOR_WAIVERS) $$models \
		-f $< $${top:+--top-module $$top} \
		> $(BUILD)/lint/$*.verilator.log 2>&1 \
		|| { cat $(BUILD)/lint/$*.verilator.log; echo "lint: Verilator found problems in $*"; status=1; }; \
	$(RESERVE) $(SLANG_MEMORY) "slang lint of $*" -- \
		slang -q -Weverything -Werror -f $(SLANG_WAIVERS) $$models \
		-f $< $${top:+--top $$top} \
		> $(BUILD)/lint/$*.slang.log 2>&1 \
		|| { cat $(BUILD)/lint/$*.slang.log; echo "lint: slang found problems in $*"; status=1; }; \
	exit $$status

# Simulation
# The Verilator builds of tb_top and tb_merge count lines and branches, so
# that make coverage can merge the data of these runs instead of running
# them again.
COVERAGE_CONFIG := dv/coverage/coverage.vlt
COVERAGE_BUILDS := --coverage-build tb_top dv/tb/tb_sim.f --coverage-build tb_merge dv/merge/tb_merge.f

# Split towers
# The model compares the jet frames of split and unsplit towers for the
# scenarios of both test lists, in slots that the simulations leave free.
COMPARE_UNSPLIT := --compare-unsplit dv/tests/tests.txt --compare-unsplit dv/tests/tests_long.txt

test: export VERILATOR_MALLOC := $(VERILATOR_MALLOC)
test:
	$(PYTHON) scripts/run_tests.py --tests dv/tests/tests.txt --known dv/tests/known_issues.txt \
		--out $(BUILD)/test --jobs $(JOBS) --coverage-config $(COVERAGE_CONFIG) $(COVERAGE_BUILDS) \
		$(COMPARE_UNSPLIT)

# Long tests
# These count a lane counter to 65535 from zero, which takes about 787,000
# clocks, so CI runs the preset form of counters_saturate instead. They
# share the builds of make test, which a later make test-long reuses, and
# keep their results apart from those of make test.
test-long: export VERILATOR_MALLOC := $(VERILATOR_MALLOC)
test-long:
	$(PYTHON) scripts/run_tests.py --tests dv/tests/tests_long.txt --known dv/tests/known_issues.txt \
		--out $(BUILD)/test --results $(BUILD)/test/results_long.tsv --jobs $(JOBS) \
		--coverage-config $(COVERAGE_CONFIG) $(COVERAGE_BUILDS)

# ET accuracy target, measured on the frames of the accuracy test with
# square windows and of accuracy_tall with every size at H 6. Both are
# measured, each with its own figures, and either missing or failing fails
# the target.
ACCURACY_SIM ?= verilator
ACCURACY_TESTS := accuracy accuracy_tall

accuracy:
	@status=0; \
	for name in $(ACCURACY_TESTS); do \
		if ! test -f $(BUILD)/test/$$name/$(ACCURACY_SIM)/received.txt; then \
			echo "accuracy: FAIL: $$name has no received frames, run the $$name test first (make test)"; \
			status=1; continue; \
		fi; \
		$(PYTHON) dv/model/accuracy.py --name $$name $(BUILD)/test/$$name/events.txt \
			$(BUILD)/test/$$name/$(ACCURACY_SIM)/received.txt || status=1; \
	done; \
	exit $$status

# Coverage
# Merges the line and branch data of the tb_top runs of the last make test
# and applies the exclusions, each with its reason, then does the same for
# the merger from the tb_merge runs. A run whose data is missing, or keyed
# to other sources, runs again first. Both always run, and either failing
# fails the target. When both targets are asked for, coverage waits for test.
coverage: export VERILATOR_MALLOC := $(VERILATOR_MALLOC)
coverage:
	status=0; \
	$(PYTHON) scripts/coverage.py --tests dv/tests/tests.txt --known dv/tests/known_issues.txt \
		--exclusions dv/coverage/exclusions.txt --config $(COVERAGE_CONFIG) \
		--test-out $(BUILD)/test --out $(BUILD)/cov --jobs $(JOBS) || status=1; \
	$(PYTHON) scripts/coverage.py --tests dv/tests/tests.txt --known dv/tests/known_issues.txt \
		--top tb_merge --filelist dv/merge/tb_merge.f --rtl rtl/sfj_merge.f --cover-lines 0 \
		--exclusions dv/coverage/merge_exclusions.txt --points dv/coverage/merge_cover_points.txt \
		--config $(COVERAGE_CONFIG) --test-out $(BUILD)/test --out $(BUILD)/cov/merge --jobs $(JOBS) \
		|| status=1; \
	exit $$status

ifneq ($(filter test ci,$(MAKECMDGOALS)),)
coverage: | test
endif

# Formal proofs
# Each proof and each deliberate test bug of the proof list runs in its own
# folder; an undecided proof or a time-out fails the target.
formal:
	$(PYTHON) dv/formal/run_formal.py --proofs dv/formal/proofs.tsv --bugs dv/formal/test_bugs.tsv \
		--out $(BUILD)/formal --jobs $(JOBS) --timeout 3600

# Mutants
MUTANT_SIM ?= fourstate

mutants-draw:
	$(PYTHON) scripts/mutants_draw.py --table dv/mutants/mutants.tsv --tests dv/tests/tests.txt

mutants:
	$(PYTHON) scripts/mutants_run.py --table dv/mutants/mutants.tsv \
		--units dv/mutants/units_enabled.txt --out $(BUILD)/mutants \
		--jobs $(JOBS) --sim $(MUTANT_SIM)

clean:
	rm -rf $(BUILD)
