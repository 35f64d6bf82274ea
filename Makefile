# Batiscan-BSU build and check targets
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/bsu_rtl.f
TOP := bsu_top
PYTHON ?= python3
JOBS ?= $(shell nproc)

# NUM_HEADS MAX_COLS ECHOES KERNEL_RADIUS of every shipped build
BUILDS := 2:512:3:2 1:512:3:2 4:1024:4:2 1:64:1:1 3:256:2:1 4:64:4:1

# Shell snippet: split $$b into the -G options of one build
GPARAMS = IFS=: read -r heads cols echoes radius <<< "$$b"; \
  gparams="-GNUM_HEADS=$$heads -GMAX_COLS=$$cols -GECHOES=$$echoes -GKERNEL_RADIUS=$$radius"

# Histogram engine: NUM_HEADS GROUP BINS ECHOES MAX_COLS of every shipped build
HIST_RTL_F := rtl/bsu_hist.f
HIST_TOP := bsu_hist_top
HIST_BUILDS := 2:16:512:3:512 1:8:256:1:64 4:32:1024:4:1024 3:8:256:2:128 1:32:512:4:256 4:16:512:1:1024
HIST_GPARAMS = IFS=: read -r heads group bins echoes cols <<< "$$b"; \
  gparams="-GNUM_HEADS=$$heads -GGROUP=$$group -GBINS=$$bins -GECHOES=$$echoes -GMAX_COLS=$$cols"

include tools/tools.mk

.PHONY: all ci lint lint-verilator lint-slang lint-format test test-model test-unit test-top test-header test-hist-top test-hist-header coverage elab formal mutants quality quality-hist synth synth-hist pnr signoff clean

all: lint test elab

ci: lint test elab coverage formal mutants

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "lint verilator $$b"; $(GPARAMS); \
	  verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP) $$gparams; \
	done; \
	for b in $(HIST_BUILDS); do \
	  echo "lint verilator engine $$b"; $(HIST_GPARAMS); \
	  verilator --lint-only -Wall -f $(HIST_RTL_F) --top-module $(HIST_TOP) $$gparams; \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "lint slang $$b"; $(GPARAMS); \
	  slang -q -f $(RTL_F) --top $(TOP) $$gparams; \
	done; \
	for b in $(HIST_BUILDS); do \
	  echo "lint slang engine $$b"; $(HIST_GPARAMS); \
	  slang -q -f $(HIST_RTL_F) --top $(HIST_TOP) $$gparams; \
	done

FORMAT_FILES := $(wildcard rtl/*.sv rtl/*.svh dv/tb/*.sv dv/tb/*.svh dv/tb_hist/*.sv dv/tb_hist/*.svh)

lint-format:
	@set -e; for f in $(FORMAT_FILES); do verible-verilog-format --verify $$f > /dev/null; done

# The model tests run on one core, so they share the unit tests' time
test:
	$(MAKE) -j2 test-model test-unit
	$(MAKE) test-top test-hist-top test-header test-hist-header

# The scene tests take minutes each, so pytest runs in MODEL_SHARDS processes
MODEL_SHARDS ?= 4

test-model:
	@mkdir -p $(BUILD); status=0; for i in $$(seq 0 $$(($(MODEL_SHARDS) - 1))); do \
	  BSU_SHARD=$$i/$(MODEL_SHARDS) PYTHONPATH=dv/model $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests \
	    > $(BUILD)/model_shard_$$i.log 2>&1 & \
	done; \
	for i in $$(seq 0 $$(($(MODEL_SHARDS) - 1))); do wait -n || status=1; done; \
	for i in $$(seq 0 $$(($(MODEL_SHARDS) - 1))); do echo "model shard $$i: $$(tail -n 1 $(BUILD)/model_shard_$$i.log)"; done; \
	[ $$status -eq 0 ] || { cat $(BUILD)/model_shard_*.log; exit 1; }

test-unit:
	$(PYTHON) dv/unit/run_units.py --build-dir $(BUILD)/unit

test-top:
	$(PYTHON) dv/run_tests.py --build-dir $(BUILD) -j $(JOBS)

test-header:
	$(MAKE) -j3 -C dv/header test sim BUILD_DIR=$(abspath $(BUILD))/header

test-hist-top:
	$(PYTHON) dv/run_hist_tests.py --build-dir $(BUILD)/hist -j $(JOBS)

test-hist-header:
	$(MAKE) -j3 -C dv/hist_header test sim BUILD_DIR=$(abspath $(BUILD))/hist_header

coverage: test
	$(PYTHON) dv/coverage.py --build-dir $(BUILD)

elab:
	$(ELAB) $(RTL_F) $(TOP) $(BUILD)/elab
	$(ELAB) $(HIST_RTL_F) $(HIST_TOP) $(BUILD)/elab_hist

formal:
	$(PYTHON) formal/run_formal.py --build-dir $(BUILD)/formal -j $(JOBS)

quality:
	$(PYTHON) dv/quality.py --build-dir $(BUILD)/quality -j $(JOBS)

quality-hist:
	$(PYTHON) dv/hist_quality.py --build-dir $(BUILD)/quality_hist

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build-dir $(BUILD)/mutants -j $(JOBS)

synth:
	$(SYNTH) $(RTL_F) $(TOP) syn/bsu.sdc $(BUILD)/synth

synth-hist:
	$(SYNTH) $(HIST_RTL_F) $(HIST_TOP) syn/bsu.sdc $(BUILD)/synth_hist

pnr:
	$(LAYOUT) pnr/config.mk $(BUILD)/pnr
	$(PYTHON) pnr/check_reports.py $(BUILD)/pnr/flow

signoff:
	@status=0; \
	$(EQUIV) pnr/config.mk $(BUILD)/pnr || status=1; \
	$(PYTHON) pnr/gate_sim.py $(BUILD)/pnr/synth/$(TOP).v --build-dir $(BUILD)/pnr/gates || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
