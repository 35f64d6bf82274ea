# Histogram engine register header test at the top level
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/hist_header
SEED ?= 1

# Folder of bsu_hist_regs.h, so that a changed copy can be tried
HEADER_DIR ?= $(ROOT)/sw

RTL_LIST := rtl/bsu_hist.f
TB := dv/hist_header/tb_bsu_hist_header.sv
PROGRAM := dv/hist_header/bsu_hist_header_test.c
SOURCES := $(addprefix $(ROOT)/,$(shell grep '^rtl/' $(ROOT)/$(RTL_LIST)) $(TB) $(PROGRAM)) \
	$(HEADER_DIR)/bsu_hist_regs.h

# NUM_HEADS GROUP BINS ECHOES MAX_COLS
CONFIGS := 2_16_512_3_512 1_8_256_1_64 4_32_1024_4_1024

params = -GNUM_HEADS=$(word 1,$(1)) -GGROUP=$(word 2,$(1)) -GBINS=$(word 3,$(1)) \
	-GECHOES=$(word 4,$(1)) -GMAX_COLS=$(word 5,$(1))

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -j 2 -CFLAGS -O0 --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -CFLAGS -I$(HEADER_DIR) --top-module tb_bsu_hist_header

.PHONY: all test sim program

all: test sim

test: $(addprefix $(BUILD_DIR)/run_,$(CONFIGS))

$(BUILD_DIR)/run_%: $(SOURCES)
	rm -rf $(BUILD_DIR)/obj_$*
	mkdir -p $(BUILD_DIR)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) $(call params,$(subst _, ,$*)) \
		--Mdir $(BUILD_DIR)/obj_$* -o tb -f $(RTL_LIST) $(TB) $(PROGRAM)
	$(BUILD_DIR)/obj_$*/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

sim: $(addprefix $(BUILD_DIR)/sim_,$(CONFIGS))

$(BUILD_DIR)/sim_%: $(SOURCES)
	mkdir -p $(BUILD_DIR)
	cd $(ROOT) && tools/sim4 --cache $(BUILD_DIR)/sim4_$* --seed $(SEED) --random-init bsu_hist_top \
		$(subst -G,-G ,$(call params,$(subst _, ,$*))) --timescale 1ns/1ps -I$(HEADER_DIR) \
		-f $(RTL_LIST) $(TB) $(PROGRAM) --top tb_bsu_hist_header | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

program:
	mkdir -p $(BUILD_DIR)
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -I$(HEADER_DIR) -c $(ROOT)/$(PROGRAM) \
		-o $(BUILD_DIR)/bsu_hist_header_test.o
