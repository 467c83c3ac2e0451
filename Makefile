# Amphora-CDE build. Targets:
#   make lint    Verilator -Wall and slang on both configurations, Verible format and syntax
#   make elab    Yosys reads the design in both configurations: no latch, loop, undriven or
#                multiply driven net
#   make test    every self-checking test (model, unit and top level), one summary line;
#                its simulations are coverage builds (COVERAGE=0 builds without coverage)
#   make test-long the long simulations that make test leaves out (marked long)
#   make coverage  line and branch coverage of rtl/ and the cover points, from make test's
#                coverage data (runs make test first when there is none); fails below 90%
#   make run     put one file through amp_cde_top (see README.md for the options)
#   make ratio   compressed sizes from the reference model beside zlib (CORPUS, HUFF, SEGMENTS)
#   make synth   ORFS synthesis and pre-placement timing at 500 MHz on ASAP7 (SYNTH_TOP, CONFIG)
#   make pnr     the stock flow to routed layouts, bring-up units one by one, and the check
#   make netlist the synthesized bring-up netlist: X-start in Icarus, one top-level test
#   make formal  SymbiYosys proofs and covers of the small control blocks, one line a task
#   make mutants the deliberate one-line RTL faults of dv/mutants/mutants.tsv, each on a copy
#   make regs    regenerate the register header, tables and model from the SystemRDL source
# Everything is built under build/ (override with BUILD=...).

SHELL        := /bin/bash
ROOT         := $(abspath .)
BUILD        ?= $(ROOT)/build
CONFIGS      := 0 1
TOP          := amp_cde_top
RTL_F        := $(ROOT)/rtl/amp_cde.f
CHK_F        := $(ROOT)/dv/assertions/amp_chk.f
JOBS         ?= $(shell nproc)
PYTHON       ?= python3.11
VENV         := $(BUILD)/venv
PY           := $(VENV)/bin/python
REQS         := $(ROOT)/dv/requirements.txt
SV_FILES     := $(shell find rtl dv/assertions dv/formal dv/models dv/netlist dv/tb dv/tests -name '*.sv' 2>/dev/null | sort)
WAIVERS      := $(ROOT)/lint/verilator_waivers.vlt

export TMPDIR := /tmp

.PHONY: all lint elab test test-long coverage run ratio synth pnr netlist formal mutants regs venv clean \
        help

all: lint elab test

help:
	@sed -n '1,17p' Makefile

# ---------------------------------------------------------------------------------------------
# Python environment (pinned versions in dv/requirements.txt)
# ---------------------------------------------------------------------------------------------
$(VENV)/.stamp: $(REQS)
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r $(REQS)
	touch $@

venv: $(VENV)/.stamp

# ---------------------------------------------------------------------------------------------
# Lint
# ---------------------------------------------------------------------------------------------
lint:
	@set -e; for cfg in $(CONFIGS); do \
	  echo "lint: verilator -Wall, Config=$$cfg"; \
	  verilator --lint-only -Wall --top-module $(TOP) -GConfig=$$cfg \
	    $(WAIVERS) -f $(RTL_F); \
	  echo "lint: verilator -Wall with checkers bound, Config=$$cfg"; \
	  verilator --lint-only -Wall --top-module $(TOP) -GConfig=$$cfg \
	    $(WAIVERS) -f $(RTL_F) -f $(CHK_F); \
	  echo "lint: slang, Config=$$cfg"; \
	  slang --quiet --top $(TOP) -G Config=$$cfg -f $(RTL_F); \
	done
	@echo "lint: verible syntax and format ($(words $(SV_FILES)) files)"
	@verible-verilog-syntax $(SV_FILES)
	@verible-verilog-format --verify --inplace $(SV_FILES)
	@echo "lint: passed"

# ---------------------------------------------------------------------------------------------
# Elaboration check in Yosys
# ---------------------------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for cfg in $(CONFIGS); do \
	  echo "elab: yosys, Config=$$cfg"; \
	  yosys -q -l $(BUILD)/elab/config$$cfg.log \
	    -p "read_slang --ignore-assertions -G Config=$$cfg --top $(TOP) -f $(RTL_F); \
	        script $(ROOT)/syn/elab.ys"; \
	done
	@echo "elab: passed"

# ---------------------------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------------------------
# The top-level builds are made at once in the background (amp_sim.py --prebuild) while the
# first tests run; workers steal queued tests from each other, so long tests do not pile up on
# one worker.
COVERAGE ?= 1
PYTEST_ARGS := -q -p no:cacheprovider --dist worksteal --durations=25

test: venv
	@mkdir -p $(BUILD)/test
	cd $(ROOT) && export AMP_BUILD=$(BUILD)/test AMP_COVERAGE=$(COVERAGE); \
	  $(PY) dv/tests/top/amp_sim.py --prebuild > $(BUILD)/test/prebuild.log 2>&1 & pre=$$!; \
	  $(PY) -m pytest dv/tests -m "not long" -n $(JOBS) $(PYTEST_ARGS) \
	  --junitxml=$(BUILD)/test/results.xml; rc=$$?; \
	  wait $$pre || { echo "test: prebuild failed, log $(BUILD)/test/prebuild.log"; rc=1; }; \
	  $(PY) $(ROOT)/dv/tests/report_figures.py $(BUILD)/test || rc=1; exit $$rc

test-long: venv
	@mkdir -p $(BUILD)/test-long
	cd $(ROOT) && AMP_BUILD=$(BUILD)/test-long AMP_COVERAGE=0 \
	  $(PY) -m pytest dv/tests -m long -n $(JOBS) $(PYTEST_ARGS) \
	  --junitxml=$(BUILD)/test-long/results.xml

# ---------------------------------------------------------------------------------------------
# Coverage: merges the coverage data of make test's runs (build/test) into build/coverage
# (report.txt, merged.dat, merged.info, annotated/); exclusions and listed cover misses, each
# with its reason, in dv/coverage/exclusions.txt
# ---------------------------------------------------------------------------------------------
coverage: venv
	@if ! find $(BUILD)/test -name 'coverage*.dat' 2>/dev/null | grep -q .; then \
	  echo "coverage: no coverage data in $(BUILD)/test, running make test"; \
	  $(MAKE) test COVERAGE=1; \
	fi
	$(PY) $(ROOT)/dv/coverage/amp_coverage.py $(BUILD)/test $(BUILD)/coverage

# ---------------------------------------------------------------------------------------------
# The main job: one file through amp_cde_top
# ---------------------------------------------------------------------------------------------
# OP compress or decompress; FMT raw, zlib, gzip, zstd (Zstandard frames) or lz4 (an LZ4 block;
# both OP=decompress only); LEVEL fast or default; HUFF auto, dynamic, fixed or stored; LANES,
# PRIME, CONFIG as in the descriptor; LATENCY memory read latency in cycles (200 for the
# specification's figures); CHUNK n: decompress as stateful jobs of n source bytes; CAP the
# descriptor's dst_cap (default: from the sizes, a decompress job's from the model's output);
# IN the input (default: a generated text case); RUN the run's folder name under build/run
# (default: named from the job), which holds the summary, the simulator's log and, unless OUT
# names another file, the output.
OP      ?= compress
FMT     ?= gzip
LEVEL   ?= fast
HUFF    ?= auto
LANES   ?= 1
PRIME   ?= 0
CONFIG  ?= 0
LATENCY ?= 100
CHUNK   ?=
CAP     ?=
RUN     ?=
IN      ?=
OUT     ?=

run: venv
	@mkdir -p $(BUILD)/run
	@cd $(ROOT) && AMP_BUILD=$(BUILD)/run $(PY) dv/run_job.py --op $(OP) --fmt $(FMT) \
	  --level $(LEVEL) --huff $(HUFF) --lanes $(LANES) --prime $(PRIME) --config $(CONFIG) \
	  --latency $(LATENCY) $(if $(IN),--in $(IN)) $(if $(OUT),--out $(OUT)) \
	  $(if $(CHUNK),--chunk $(CHUNK)) $(if $(CAP),--cap $(CAP)) $(if $(RUN),--run $(RUN))

# ---------------------------------------------------------------------------------------------
# Compression ratio from the reference model: CORPUS (files or folders, default the generated
# cases), HUFF auto (default here) or fixed
# ---------------------------------------------------------------------------------------------
CORPUS ?=
RATIO_HUFF := $(if $(filter command line environment,$(origin HUFF)),$(HUFF),auto)

ratio: venv
	cd $(ROOT) && $(PY) dv/ratio.py --huff $(RATIO_HUFF) --config $(CONFIG) $(if $(SEGMENTS),--segments) \
	  --cases $(BUILD)/ratio/cases $(CORPUS)

# ---------------------------------------------------------------------------------------------
# Synthesis and timing (outside CI)
# ---------------------------------------------------------------------------------------------
SYNTH_TOP ?= $(TOP)
synth:
	$(MAKE) -C syn synth DESIGN=$(SYNTH_TOP) CONFIG=$(CONFIG) BUILD=$(BUILD)/synth

# The bring-up configuration, unit by unit from one config.mk and unit.sdc (the register
# block with constraint.sdc's two clocks; a repeated unit once), each run from scratch, then
# syn/pnr_check.py's line a unit on the metrics of those runs. Every unit is tried; the target
# fails if the flow failed on any unit or the check fails. Not laid out: the two path
# wrappers, which have interface ports and no flat wrapper.
# Runs done and missed are in doc/known_issues.rst ("Timing and layout").
PNR_UNITS ?= amp_regs_flat amp_gather_flat amp_gather_jobs_flat amp_seg_sched_flat amp_feeder_flat \
             amp_dbg_flat amp_match_lane_flat amp_qm_flat amp_copy_engine_flat amp_tok_buf_flat \
             amp_encoder_flat amp_huff_builder_flat amp_rdma_flat amp_wdma_flat amp_inf_lane_flat
pnr:
	@failed=""; check=""; \
	for u in $(PNR_UNITS); do \
	  $(MAKE) -C syn pnr DESIGN=$$u CONFIG=1 BUILD=$(BUILD)/pnr || \
	    { echo "pnr: $$u: the flow failed"; failed="$$failed $$u"; }; \
	done; \
	python3 $(ROOT)/syn/pnr_check.py $(BUILD)/pnr 1 $(PNR_UNITS) || check=1; \
	if [ -n "$$failed" ]; then echo "pnr: the flow failed on:$$failed"; fi; \
	test -z "$$failed" && test -z "$$check"

# Netlist checks of the bring-up configuration (outside CI, with make pnr): the netlist of
# make synth SYNTH_TOP=amp_cde_top CONFIG=1, with the platform's standard-cell Verilog views
# and the project's macro models. Icarus, from X: every control output known after the reset
# (dv/netlist/amp_xstart_tb.sv); Verilator: one top-level test (dv/netlist/test_netlist_top.py).
FLOW_HOME   ?= /opt/orfs/flow
NETLIST     ?= $(BUILD)/synth/$(TOP)_c1/results/asap7/$(TOP)_c1/base/1_2_yosys.v
CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(wildcard $(CELL_DIR)/empty.v)
MACRO_SIMS  := $(addprefix $(ROOT)/,$(shell grep -v '^\s*$$' $(ROOT)/dv/models/amp_macro_models.f))
netlist: venv
	@test -f $(NETLIST) || { echo "netlist: FAILED, no netlist $(NETLIST)" \
	  "(make synth SYNTH_TOP=$(TOP) CONFIG=1 writes it)"; exit 1; }
	@test -n "$(filter %empty.v,$(CELL_MODELS))" || { echo "netlist: FAILED, no cell models" \
	  "in $(CELL_DIR)"; exit 1; }
	@mkdir -p $(BUILD)/netlist
	iverilog -g2012 -gno-specify -o $(BUILD)/netlist/xstart.vvp -s amp_xstart_tb \
	  $(ROOT)/dv/netlist/amp_xstart_tb.sv $(CELL_MODELS) $(MACRO_SIMS) $(NETLIST)
	vvp -n $(BUILD)/netlist/xstart.vvp > $(BUILD)/netlist/xstart.log 2>&1; \
	  grep "^xstart:" $(BUILD)/netlist/xstart.log; grep -q "^xstart: PASS" $(BUILD)/netlist/xstart.log
	cd $(ROOT) && AMP_BUILD=$(BUILD)/netlist AMP_NETLIST=$(NETLIST) \
	  AMP_CELLS="$(subst $(eval) ,:,$(strip $(CELL_MODELS)))" \
	  $(PY) -m pytest dv/netlist $(PYTEST_ARGS) --junitxml=$(BUILD)/netlist/results.xml

# ---------------------------------------------------------------------------------------------
# Formal proofs
# ---------------------------------------------------------------------------------------------
FORMAL_SBY := $(sort $(wildcard $(ROOT)/dv/formal/*.sby))

# Every task of every dv/formal/*.sby, one line each; a proof or cover that fails, times out
# (the sby files set a timeout), is undecided or cannot run makes the target fail.
formal:
	@mkdir -p $(BUILD)/formal
	@command -v sby > /dev/null || { echo "formal: FAILED, sby not found"; exit 1; }
	@[ -n "$(FORMAL_SBY)" ] || { echo "formal: FAILED, no dv/formal/*.sby"; exit 1; }
	@rc=0; start=$$(date +%s); for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  tasks=$$(sby --dumptasks $$f) && [ -n "$$tasks" ] || \
	    { echo "formal: $$n FAILED (no tasks)"; rc=1; continue; }; \
	  for t in $$tasks; do \
	    t0=$$(date +%s); dir=$(BUILD)/formal/$${n}_$$t; \
	    (cd $(BUILD)/formal && AMP_ROOT=$(ROOT) sby -f --prefix $(BUILD)/formal/$$n $$f $$t \
	      > $$dir.log 2>&1); trc=$$?; \
	    res=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); res=$${res:-ERROR}; \
	    [ $$trc -eq 0 ] && [ "$$res" = PASS ] || { rc=1; [ "$$res" = PASS ] && res=ERROR; }; \
	    printf 'formal: %-16s %-12s %-7s %4ss  %s\n' $$n $$t $$res $$(( $$(date +%s) - t0 )) \
	      $$dir.log; \
	  done; \
	done; \
	echo "formal: $$(( $$(date +%s) - start ))s in all"; \
	[ $$rc -eq 0 ] && echo "formal: passed" || { echo "formal: FAILED"; exit 1; }

# ---------------------------------------------------------------------------------------------
# Mutants: each deliberate test bug of dv/mutants/mutants.tsv on its own copy of rtl/, dv/ and
# sw/ under build/mutants/, against the test that catches it (killed, or shown equivalent)
# ---------------------------------------------------------------------------------------------
mutants: venv
	cd $(ROOT) && $(PY) dv/mutants/run_mutants.py run --build $(BUILD) --jobs $(JOBS) \
	  --python $(PY)

# ---------------------------------------------------------------------------------------------
# Register map outputs (generated, committed)
# ---------------------------------------------------------------------------------------------
regs: venv
	$(PY) rtl/regs/gen_regs_doc.py rtl/regs/amp_cde_regs.rdl

clean:
	rm -rf $(BUILD)
