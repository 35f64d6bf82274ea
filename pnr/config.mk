# Layout of bsu_top on IHP SG13G2 with the stock flow scripts

export DESIGN_NAME = bsu_top
export DESIGN_NICKNAME = bsu
export PLATFORM = ihp-sg13g2

BSU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BSU_RTL := $(shell grep -v '^+' $(BSU_ROOT)/rtl/bsu_rtl.f)

export VERILOG_FILES = $(addprefix $(BSU_ROOT)/,$(BSU_RTL))
export VERILOG_INCLUDE_DIRS = $(BSU_ROOT)/rtl
export VERILOG_DEFINES = -D BSU_SRAM_MACROS
export SDC_FILE = $(BSU_ROOT)/syn/bsu.sdc

# Reduced build
# Every unit with two heads, but small line buffers and a single echo.
BSU_NUM_HEADS ?= 2
BSU_MAX_COLS ?= 64
BSU_ECHOES ?= 1
BSU_KERNEL_RADIUS ?= 2
export VERILOG_TOP_PARAMS = NUM_HEADS $(BSU_NUM_HEADS) MAX_COLS $(BSU_MAX_COLS) \
  ECHOES $(BSU_ECHOES) KERNEL_RADIUS $(BSU_KERNEL_RADIUS)

# Corners
export CORNERS = slow fast

# SRAM macros
BSU_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
# Every single-port macro that rtl/bsu_sram_1p.sv can pick
BSU_MACROS = $(foreach depth,256 512 1024,$(foreach width,16 32 64,RM_IHPSG13_1P_$(depth)x$(width)_c2_bm_bist))
export ADDITIONAL_LEFS = $(foreach m,$(BSU_MACROS),$(BSU_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(BSU_MACROS),$(BSU_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(BSU_MACROS),$(BSU_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(BSU_MACROS),$(BSU_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(BSU_MACROS),$(BSU_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export MACRO_PLACE_HALO = 30 30
export PDN_TCL = $(BSU_ROOT)/pnr/pdn.tcl

# The synchronized reset stays one unbuffered net until clock tree synthesis,
# so the floorplan repair sees it as a setup failure of hundreds of
# nanoseconds. These hooks hide its paths during that step only.
export PRE_FLOORPLAN_TCL = $(BSU_ROOT)/pnr/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(BSU_ROOT)/pnr/reset_timed.tcl

# Placement and repair
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05

# Reports
export POST_FINAL_REPORT_TCL = $(BSU_ROOT)/pnr/final_summary.tcl

# Routing
export ROUTING_LAYER_ADJUSTMENT = 0.2
