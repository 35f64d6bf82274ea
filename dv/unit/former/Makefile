# Window former and line store unit test over several builds
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/unit/former
SEED ?= 1

# Line, branch and cover-point counters, one data file per build under coverage/
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt

SOURCES := $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/dv/unit/former/unit.f)))
RANDOM_INIT := bsu_sram_1p bsu_line_store bsu_window_former bsu_window_flush bsu_window_park \
	bsu_window_regs

# Kernel radius, echoes, heads and partition size of each build
BUILDS := r2_e3_h2 r1_e3_h2 r2_e4_h3 r1_e1_h4 r2_e2_h4 r2_e3_h1 r1_e1_h1
PARAMS_r2_e3_h2 := KERNEL_RADIUS=2 ECHOES=3 NUM_HEADS=2 MAX_COLS=64
PARAMS_r1_e3_h2 := KERNEL_RADIUS=1 ECHOES=3 NUM_HEADS=2 MAX_COLS=64
PARAMS_r2_e4_h3 := KERNEL_RADIUS=2 ECHOES=4 NUM_HEADS=3 MAX_COLS=100
PARAMS_r1_e1_h4 := KERNEL_RADIUS=1 ECHOES=1 NUM_HEADS=4 MAX_COLS=1024
PARAMS_r2_e2_h4 := KERNEL_RADIUS=2 ECHOES=2 NUM_HEADS=4 MAX_COLS=512
PARAMS_r2_e3_h1 := KERNEL_RADIUS=2 ECHOES=3 NUM_HEADS=1 MAX_COLS=512
PARAMS_r1_e1_h1 := KERNEL_RADIUS=1 ECHOES=1 NUM_HEADS=1 MAX_COLS=512

.PHONY: test sim

test: $(addprefix $(BUILD_DIR)/test_,$(BUILDS))

sim: $(addprefix $(BUILD_DIR)/sim_,$(BUILDS))

$(BUILD_DIR)/test_%: $(SOURCES)
	rm -rf $(BUILD_DIR)/obj_$*
	mkdir -p $(BUILD_DIR)/coverage
	verilator --binary --timing --assert -j 2 -CFLAGS -O0 -I$(ROOT)/rtl --top-module tb_former \
		$(addprefix -G,$(PARAMS_$*)) -GSEED=$(SEED) $(COVERAGE) --Mdir $(BUILD_DIR)/obj_$* -o tb \
		$(SOURCES)
	$(BUILD_DIR)/obj_$*/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(BUILD_DIR)/coverage/$*.dat | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

$(BUILD_DIR)/sim_%: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4_$* --seed $(SEED) \
		$(addprefix --random-init ,$(RANDOM_INIT)) $(addprefix -G ,$(PARAMS_$*)) -G SEED=$(SEED) \
		-I$(ROOT)/rtl $(SOURCES) --top tb_former | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@
