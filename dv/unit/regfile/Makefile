# Register file unit test
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/unit/regfile
SEED ?= 1

# Line, branch and cover-point counters, one data file per build under coverage/
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/regfile/regfile_tb.f))
DPI := $(ROOT)/dv/unit/regfile/bsu_regs_dpi.c
RTL := $(filter $(ROOT)/rtl/%,$(SOURCES))

# NUM_HEADS MAX_COLS ECHOES KERNEL_RADIUS
CONFIGS := 2_512_3_2 1_64_1_1 4_1024_4_1 3_100_2_2

params = -GNUM_HEADS=$(word 1,$(1)) -GMAX_COLS=$(word 2,$(1)) -GECHOES=$(word 3,$(1)) \
	-GKERNEL_RADIUS=$(word 4,$(1))

# The testbench preloads the 32-bit counters by hierarchical assignment, which
# Verilator reports as a second driver, and compares narrow fields with integer
# constants.
VERILATOR_FLAGS := --binary --timing --assert -j 2 -CFLAGS -O0 --timescale 1ns/1ps \
	-Wno-MULTIDRIVEN -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	-I$(ROOT)/rtl -CFLAGS -I$(ROOT)/sw --top-module tb_bsu_regfile

.PHONY: test sim lint header

test: $(addprefix $(BUILD_DIR)/run_,$(CONFIGS))

$(BUILD_DIR)/run_%: $(SOURCES) $(DPI) $(ROOT)/sw/bsu_regs.h
	rm -rf $(BUILD_DIR)/obj_$*
	mkdir -p $(BUILD_DIR)/coverage
	verilator $(VERILATOR_FLAGS) $(COVERAGE) $(call params,$(subst _, ,$*)) \
		--Mdir $(BUILD_DIR)/obj_$* -o tb $(SOURCES) $(DPI)
	$(BUILD_DIR)/obj_$*/tb +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(BUILD_DIR)/coverage/$*.dat | tee $@.log
	grep -q '^PASS' $@.log
	touch $@

sim: $(addprefix $(BUILD_DIR)/sim_,$(CONFIGS))

$(BUILD_DIR)/sim_%: $(SOURCES) $(DPI) $(ROOT)/sw/bsu_regs.h
	mkdir -p $(BUILD_DIR)
	$(ROOT)/tools/sim4 --cache $(BUILD_DIR)/sim4 --seed $(SEED) --random-init bsu_regfile \
		$(subst -G,-G ,$(call params,$(subst _, ,$*))) --timescale 1ns/1ps \
		-I$(ROOT)/rtl -I$(ROOT)/sw $(SOURCES) $(DPI) --top tb_bsu_regfile | tee $@.log
	grep -q '^PASS' $@.log
	touch $@

lint:
	verilator --lint-only -Wall -I$(ROOT)/rtl $(ROOT)/dv/unit/regfile/lint.vlt $(RTL) \
		--top-module bsu_regfile
	slang -I$(ROOT)/rtl $(RTL) --top bsu_regfile

header:
	mkdir -p $(BUILD_DIR)
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -I$(ROOT)/sw -c $(DPI) -o $(BUILD_DIR)/bsu_regs_dpi.o
