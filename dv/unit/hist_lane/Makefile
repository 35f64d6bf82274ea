# Histogram scan and lane unit test over three builds
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/unit/hist_lane
SEED ?= 1

# Random groups of the two-state run; the four-state run keeps the testbench default
RANDOM_GROUPS ?= 240

# Line, branch and cover-point counters, one data file per build under coverage/
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt

# Builds: GROUP, BINS and ECHOES
BUILDS := g8e4 g16e1 g8e3
PARAMS_g8e4 := GROUP=8 BINS=256 ECHOES=4
PARAMS_g16e1 := GROUP=16 BINS=512 ECHOES=1
PARAMS_g8e3 := GROUP=8 BINS=256 ECHOES=3

SOURCES := $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/dv/unit/hist_lane/unit.f)))

.PHONY: test sim

test: $(addprefix $(BUILD_DIR)/test_,$(BUILDS))

sim: $(addprefix $(BUILD_DIR)/sim_,$(BUILDS))

$(BUILD_DIR)/test_%: $(SOURCES)
	rm -rf $(BUILD_DIR)/obj_$*
	mkdir -p $(BUILD_DIR)/coverage
	verilator --binary --timing --assert -j 2 -CFLAGS -O0 -I$(ROOT)/rtl --top-module tb_hist_lane \
		$(addprefix -G,$(PARAMS_$*)) -GSEED=$(SEED) -GRANDOM_GROUPS=$(RANDOM_GROUPS) $(COVERAGE) \
		--Mdir $(BUILD_DIR)/obj_$* -o tb $(SOURCES)
	$(BUILD_DIR)/obj_$*/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(BUILD_DIR)/coverage/$*.dat | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

$(BUILD_DIR)/sim_%: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4_$* --seed $(SEED) \
		$(addprefix -G ,$(PARAMS_$*)) -G SEED=$(SEED) \
		-I$(ROOT)/rtl $(SOURCES) --top tb_hist_lane | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@
