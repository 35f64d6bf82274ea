# Register header test at the top level
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/header
SEED ?= 1

RTL_LIST := rtl/bsu_rtl.f
TB := dv/header/tb_bsu_header.sv
PROGRAM := dv/header/bsu_header_test.c
SOURCES := $(addprefix $(ROOT)/,$(shell grep '^rtl/' $(ROOT)/$(RTL_LIST)) $(TB) $(PROGRAM)) \
	$(ROOT)/sw/bsu_regs.h

# NUM_HEADS MAX_COLS ECHOES KERNEL_RADIUS
CONFIGS := 2_512_3_2 4_1024_4_2 1_64_1_1

params = -GNUM_HEADS=$(word 1,$(1)) -GMAX_COLS=$(word 2,$(1)) -GECHOES=$(word 3,$(1)) \
	-GKERNEL_RADIUS=$(word 4,$(1))

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -j 2 -CFLAGS -O0 --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -CFLAGS -I$(ROOT)/sw --top-module tb_bsu_header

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
	cd $(ROOT) && tools/sim4 --cache $(BUILD_DIR)/sim4_$* --seed $(SEED) --random-init bsu_top \
		$(subst -G,-G ,$(call params,$(subst _, ,$*))) --timescale 1ns/1ps -I$(ROOT)/sw \
		-f $(RTL_LIST) $(TB) $(PROGRAM) --top tb_bsu_header | tee $@.log
	grep -q '^TEST PASSED' $@.log
	touch $@

program:
	mkdir -p $(BUILD_DIR)
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -I$(ROOT)/sw -c $(ROOT)/$(PROGRAM) \
		-o $(BUILD_DIR)/bsu_header_test.o
