# Commands of the team's tools, included by the top-level Makefile
#
# gatesyn: elaboration check and synthesis
# laypnr: place and route under the stock OpenROAD-flow-scripts
# poppy: the four-state simulator
# eqcheck: equivalence of netlists against the RTL

GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
POPPY ?= poppy
EQCHECK ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow

.PHONY: check-tools elab

check-tools:
	@for tool in $(GATESYN) $(POPPY) $(EQCHECK) laypnr; do \
		command -v $$tool > /dev/null || { echo "check-tools: $$tool is not on PATH"; exit 1; }; \
		echo "check-tools: $$($$tool --version 2>&1 | grep -v '^generated-by' | head -1)"; \
	done

# Four-state simulator, as templates for scripts/run_tests.py
# One thread a run, so that each run is one of the runner's jobs. With its
# default threads a run took three cores, and in CI the runs beside the
# Verilator build of tb_top left that build a quarter of a core a process.
export SIM4_CMD := $(POPPY) sim --threads 1 --build-threads 1 {cache} -f {filelist} --top {top} --seed {seed} {random_start}
export SIM4_RANDOM_START := --two-state=random:{seed} --two-state-module {module}
export SIM4_ELAB_CMD := $(POPPY) elab -f {filelist} --top {top}

# Compile cache of make test, one folder for each top and file list
# poppy keys its cache by the command line without the seed, plusargs and
# --two-state options, checks an entry against the stat of every file it
# reads and writes through a new file and a link, so runs that start
# together are safe. It wrote no entry for tb_merge and tb_sort. A cached
# run gains most on tb_top and little where the design starts from a
# random state. The mutants run each test once in a copy of their own,
# where the cache would only add a write of about a gigabyte, so only
# make test sets it.
test: export SIM4_CACHE := --cache {folder}

# Elaboration check
# The chip rules refuse combinational loops and undriven or multiply driven
# nets, and --no-latches refuses latches. The run record must say pass and
# the log must hold no warning. The macro models are trusted and not judged.
# The instance and the merger are checked each from its own file list.
ELAB_TOPS := sfj_top sfj_merge

elab: $(addprefix elab-,$(ELAB_TOPS))

elab-%: rtl/%.f
	@rm -rf $(BUILD)/elab/$* && mkdir -p $(BUILD)/elab/$*
	@echo "elab: $* from $<"
	@$(GATESYN) --run-record $(BUILD)/elab/$*/run.json lint --top $* --rules chip --no-latches \
		$(addprefix --ours ,$(MACRO_MODELS)) \
		--lists $(BUILD)/elab/$*/$*. -f $< > $(BUILD)/elab/$*/elab.log 2>&1 \
		|| { cat $(BUILD)/elab/$*/elab.log; echo "elab: refused, see $(BUILD)/elab/$*/elab.log"; exit 1; }
	@$(PYTHON) tools/elab_check.py $(BUILD)/elab/$*/run.json $(BUILD)/elab/$*/elab.log $(BUILD)/elab/$*/$*.latch.txt

# Libraries
# Slow corner (SS, 0.63 V, 100 C) for synthesis, and the fast one (FF) for
# hold in layout. Macros that the RTL instantiates add their own Liberty
# files last, because the first file sets the time unit.
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Files of a list, and the macros that they instantiate
filelist_files = $(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(1) | tr -s ' \t' '\n\n' | grep -v '^[-+]' | grep .)
macro_libs = $(foreach macro,$(sort $(shell grep -ohE '\bfake(ram7|regfile)_[0-9]+x[0-9]+\b' $(call filelist_files,$(1)) /dev/null)),$(ASAP7_LIB_DIR)/$(macro).lib)

# Whole-block synthesis
# TOP=sfj_merge synthesizes the merger instead of the instance.
SYNTH_DIR := $(BUILD)/synth/$(TOP)

synth: $(TOP_FILELIST)
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synth: $(TOP) at the slow corner, log $(SYNTH_DIR)/synth.log"
	$(GATESYN) tools/synth.tcl $(TOP) $(TOP_FILELIST) syn/constraints.sdc $(SYNTH_DIR) $(JOBS) \
		$(ASAP7_SS_LIBS) $(call macro_libs,$(TOP_FILELIST)) \
		> $(SYNTH_DIR)/$(TOP).timing.rpt 2> $(SYNTH_DIR)/synth.log \
		|| { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-04[02]\]|^Warning' $(SYNTH_DIR)/synth.log || true
	@awk -f tools/timing_tsv.awk $(SYNTH_DIR)/$(TOP).timing.rpt > $(SYNTH_DIR)/timing.tsv
	@$(PYTHON) scripts/timing_summary.py --top $(TOP) $(SYNTH_DIR)/timing.tsv

# Unit-by-unit layout
# Each unit is synthesized on its own, laid out by the stock flow with
# laypnr in place of openroad, and its routed netlist is proved equal to
# its RTL. Only exit 0 of eqcheck counts as proved; its verdict goes to
# eq/verdict.txt, which the layout summary reads together with the flow's
# reports, so that a failed layout still shows every figure.
# Units without a module of their own name have no single top and are
# left out unless named.
unit_has_top = $(shell grep -lsE '^\s*module\s+$(1)\b' $(call filelist_files,rtl/$(1).f))
PNR_UNITS ?= $(foreach unit,$(patsubst rtl/%.f,%,$(UNIT_FILELISTS)),$(if $(call unit_has_top,$(unit)),$(unit)))
PNR_DIR := $(BUILD)/pnr

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@echo "pnr: done for $(PNR_UNITS)"

pnr-%: rtl/%.f
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/syn $(PNR_DIR)/$*/eq/in
	@echo "pnr: $* synthesis"
	$(GATESYN) tools/synth.tcl $* $< syn/constraints.sdc $(PNR_DIR)/$*/syn $(JOBS) \
		$(ASAP7_SS_LIBS) $(call macro_libs,$<) \
		> $(PNR_DIR)/$*/syn/$*.timing.rpt 2> $(PNR_DIR)/$*/syn/synth.log \
		|| { tail -20 $(PNR_DIR)/$*/syn/synth.log; exit 1; }
	@awk -f tools/timing_tsv.awk $(PNR_DIR)/$*/syn/$*.timing.rpt > $(PNR_DIR)/$*/syn/timing.tsv
	@$(PYTHON) scripts/timing_summary.py --top $* $(PNR_DIR)/$*/syn/timing.tsv || true
	@echo "pnr: $* layout, logs in $(PNR_DIR)/$*/flow/logs"
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		UNIT=$* UNIT_FILELIST=$(CURDIR)/$< REPO_ROOT=$(CURDIR) \
		WORK_HOME=$(CURDIR)/$(PNR_DIR)/$*/flow \
		SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$*/syn/$*.v \
		OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) \
		> $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@echo "pnr: $* equivalence of the routed netlist"
	@$(GATESYN) ref --top $* $(addprefix --lib ,$(call macro_libs,$<)) -o $(PNR_DIR)/$*/eq/in/ref.v --findings $(PNR_DIR)/$*/eq/in/ref.found -f $< \
		> $(PNR_DIR)/$*/eq/ref.log 2>&1 || { cat $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	@cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(PNR_DIR)/$*/syn/stages $(PNR_DIR)/$*/eq/in/stages
	@tools/eqcheck_job.sh $* $(ASAP7_SS_LIBS) $(call macro_libs,$<) > $(PNR_DIR)/$*/eq/job.yaml
	@status=0; cd $(PNR_DIR)/$*/eq && { $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?; }; \
	verdict=$$(grep -h 'Verdict' eqcheck.log | sed 's/^.*Verdict/Verdict/' | tail -1); \
	echo "$${verdict:-no verdict line in eqcheck.log}"; \
	if [ $$status -eq 0 ]; then echo proved; else echo "not proved"; echo "eqcheck exit $$status"; fi > verdict.txt; \
	echo "$${verdict:-no verdict line}" >> verdict.txt
	@$(PYTHON) scripts/layout_summary.py $(PNR_DIR)/$*/flow/reports/asap7/$*/base \
		--equivalence $(PNR_DIR)/$*/eq/verdict.txt --corners WC BC

# Netlist simulation
# The netlist of make synth runs one test of dv/gate/tests.txt in poppy with
# the platform's RVT cell models, the macro models and the testbench of its
# top, with every flop starting at X. The RTL checkers are left out because
# they name RTL internals. -nospecify drops the cells' specify blocks, whose
# delays and limits are all zero, and makes the run about four times
# faster. The gate file lists of dv/gate read build/gatesim/TOP/netlist.f,
# so GATESIM_DIR stays there.
GATESIM_DIR := $(BUILD)/gatesim/$(TOP)
GATESIM_TEST ?= $(if $(filter sfj_merge,$(TOP)),merge_basic,basic)
GATESIM_THREADS ?= 2
ASAP7_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: gatesim

gatesim:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "gatesim: no netlist $(SYNTH_DIR)/$(TOP).v, run make synth first"; exit 1; }
	@stale=$$(find $(call filelist_files,$(TOP_FILELIST)) -newer $(SYNTH_DIR)/$(TOP).v | head -1); \
	test -z "$$stale" || { echo "gatesim: $$stale is newer than the netlist, run make synth again"; exit 1; }
	@test "$(words $(ASAP7_CELL_MODELS))" = 5 || { echo "gatesim: expected 5 RVT cell model files in $(ASAP7_CELL_DIR)"; exit 1; }
	@rm -rf $(GATESIM_DIR) && mkdir -p $(GATESIM_DIR)
	@{ echo $(SYNTH_DIR)/$(TOP).v; for model in $(ASAP7_CELL_MODELS); do echo "-v $$model"; done; } > $(GATESIM_DIR)/netlist.f
	@echo "gatesim: $(SYNTH_DIR)/$(TOP).v with $(words $(ASAP7_CELL_MODELS)) cell model files, from X"
	@SIM4_ELAB_CMD='$(POPPY) elab -nospecify --timescale 1ns/1ps --build-threads $(GATESIM_THREADS) -f {filelist} --top {top}' \
	SIM4_CMD='$(POPPY) sim -nospecify --timescale 1ns/1ps --threads $(GATESIM_THREADS) --build-threads $(GATESIM_THREADS) -f {filelist} --top {top} --seed {seed}' \
	SIM4_RANDOM_START='' \
		$(PYTHON) scripts/run_tests.py --tests dv/gate/tests.txt --known '' --only $(GATESIM_TEST) --sim fourstate \
		--out $(GATESIM_DIR) --jobs 1 || true
	@$(PYTHON) dv/gate/check_gate.py --top $(TOP) --netlist $(SYNTH_DIR)/$(TOP).v \
		--checker dv/gate/$(TOP)_gate_bind.sv \
		--log $(GATESIM_DIR)/$(GATESIM_TEST)/fourstate.log --results $(GATESIM_DIR)/results.tsv --test $(GATESIM_TEST)
