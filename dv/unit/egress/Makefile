# Egress unit test: four builds side by side, in both simulators
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/unit/egress
SEED ?= 1

# Line, branch and cover-point counters, one data file per build under coverage/
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt

SOURCES := $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/dv/unit/egress/unit.f)))
RANDOM_INIT := bsu_egress bsu_egress_admit bsu_egress_pages bsu_egress_arbiter bsu_fifo bsu_sram_1p

.PHONY: test sim

test: $(BUILD_DIR)/test.pass

$(BUILD_DIR)/test.pass: $(SOURCES)
	rm -rf $(BUILD_DIR)/obj
	mkdir -p $(BUILD_DIR)/coverage
	verilator --binary --timing --assert -j 2 -CFLAGS -O0 -I$(ROOT)/rtl --top-module tb_egress \
		$(COVERAGE) --Mdir $(BUILD_DIR)/obj -o tb $(SOURCES)
	$(BUILD_DIR)/obj/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(BUILD_DIR)/coverage/test.dat +egress_seed=$(SEED) \
		| tee $(BUILD_DIR)/test.log
	grep -q '^TEST PASSED' $(BUILD_DIR)/test.log
	touch $@

sim: $(BUILD_DIR)/sim.pass

$(BUILD_DIR)/sim.pass: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4 --seed $(SEED) \
		$(addprefix --random-init ,$(RANDOM_INIT)) -I$(ROOT)/rtl $(SOURCES) --top tb_egress \
		+egress_seed=$(SEED) | tee $(BUILD_DIR)/sim.log
	grep -q '^TEST PASSED' $(BUILD_DIR)/sim.log
	touch $@
