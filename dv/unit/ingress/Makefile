# Ingress and classifier unit test over several echo counts
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/unit/ingress
SEED ?= 1

# Line, branch and cover-point counters, one data file per build under coverage/
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt

ECHO_COUNTS := 1 3 4

SOURCES := $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/dv/unit/ingress/unit.f)))
RANDOM_INIT := bsu_reset_sync bsu_ingress bsu_classifier bsu_fifo

.PHONY: test sim

test: $(addprefix $(BUILD_DIR)/test_,$(ECHO_COUNTS))

sim: $(addprefix $(BUILD_DIR)/sim_,$(ECHO_COUNTS))

$(BUILD_DIR)/test_%: $(SOURCES)
	rm -rf $(BUILD_DIR)/obj_$*
	mkdir -p $(BUILD_DIR)/coverage
	verilator --binary --timing --assert -j 2 -CFLAGS -O0 -I$(ROOT)/rtl --top-module tb_ingress \
		-GECHOES=$* -GSEED=$(SEED) $(COVERAGE) --Mdir $(BUILD_DIR)/obj_$* -o tb $(SOURCES)
	$(BUILD_DIR)/obj_$*/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(BUILD_DIR)/coverage/$*.dat | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

$(BUILD_DIR)/sim_%: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4_$* --seed $(SEED) \
		$(addprefix --random-init ,$(RANDOM_INIT)) -G ECHOES=$* -G SEED=$(SEED) \
		-I$(ROOT)/rtl $(SOURCES) --top tb_ingress | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@
