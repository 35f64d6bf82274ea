# Accumulator unit test over group and bin counts
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/unit/hist_accum
SEED ?= 1

# Line, branch and cover-point counters, one data file per build under coverage/
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt

# Builds as GROUP_BINS, the last at a size the proofs use
BUILDS := 8_256 16_512 32_256 32_1024 2_8

SOURCES := $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/dv/unit/hist_accum/unit.f)))
RANDOM_INIT := bsu_reset_sync bsu_hist_accum

group = $(word 1,$(subst _, ,$1))
bins = $(word 2,$(subst _, ,$1))

.PHONY: test sim

test: $(addprefix $(BUILD_DIR)/test_,$(BUILDS))

sim: $(addprefix $(BUILD_DIR)/sim_,$(BUILDS))

# Explicit X values become random ones, so a read of a word in the cycle of its
# write gives a wrong count here as well.
$(BUILD_DIR)/test_%: $(SOURCES)
	rm -rf $(BUILD_DIR)/obj_$*
	mkdir -p $(BUILD_DIR)/coverage
	verilator --binary --timing --assert -j 2 -CFLAGS -O0 -I$(ROOT)/rtl --top-module tb_hist_accum \
		--x-assign unique --x-initial unique \
		-GGROUP=$(call group,$*) -GBINS=$(call bins,$*) -GSEED=$(SEED) $(COVERAGE) \
		--Mdir $(BUILD_DIR)/obj_$* -o tb $(SOURCES)
	$(BUILD_DIR)/obj_$*/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(BUILD_DIR)/coverage/$*.dat | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

# Each build runs twice: from a random start state, and with everything but the
# reset synchronizer unknown at the start. A random start also makes the RAMs
# two-state, so only the second run shows a read in the cycle of its write as X.
$(BUILD_DIR)/sim_%: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4_$* --seed $(SEED) \
		$(addprefix --random-init ,$(RANDOM_INIT)) \
		-G GROUP=$(call group,$*) -G BINS=$(call bins,$*) -G SEED=$(SEED) \
		-I$(ROOT)/rtl $(SOURCES) --top tb_hist_accum | tee $@.log
	grep -q '^TEST PASSED' $@.log
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4_unknown_$* --seed $(SEED) \
		--random-init bsu_reset_sync \
		-G GROUP=$(call group,$*) -G BINS=$(call bins,$*) -G SEED=$(SEED) \
		-I$(ROOT)/rtl $(SOURCES) --top tb_hist_accum | tee $@.unknown.log
	grep -q '^TEST PASSED' $@.unknown.log
	touch $@
