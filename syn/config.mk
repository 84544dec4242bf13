export PLATFORM = asap7
export DESIGN_NAME ?= itc_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export RTL_DIR := $(abspath $(SYN_DIR)/../rtl)
# the whole block from its file list, or one unit with the package and the wrappers
# a sub-module (itc_acq_corr) reads the file set of its unit (itc_acq), and slang keeps the
# modules below the top that DESIGN_NAME names
export UNIT_NAME := $(word 1,$(subst _, ,$(DESIGN_NAME)))_$(word 2,$(subst _, ,$(DESIGN_NAME)))
UNIT_FILES = $(RTL_DIR)/itc_pkg.sv $(RTL_DIR)/itc_rxin_sin_pkg.sv $(RTL_DIR)/itc_sincos_pkg.sv \
  $(filter-out %/itc_rxin_sin_pkg.sv,$(wildcard $(RTL_DIR)/$(UNIT_NAME)_pkg.sv $(RTL_DIR)/$(UNIT_NAME)_*_pkg.sv)) \
  $(RTL_DIR)/itc_sync.sv $(RTL_DIR)/itc_clk_gate.sv $(RTL_DIR)/itc_ram_sp.sv $(RTL_DIR)/itc_ram_1r1w.sv \
  $(filter-out %_pkg.sv,$(wildcard $(RTL_DIR)/$(UNIT_NAME)_*.sv)) $(RTL_DIR)/$(UNIT_NAME).sv \
  $(wildcard $(SYN_DIR)$(DESIGN_NAME).sv)
ifeq ($(DESIGN_NAME),itc_top)
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/itc_top.f))
else
export VERILOG_FILES = $(UNIT_FILES)
endif
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# ABC ran past an hour on the flattened block, so the whole block is mapped module by module
ifeq ($(DESIGN_NAME),itc_top)
export SYNTH_HIERARCHICAL ?= 1
# ABC's speed script fails an internal assertion (Aig_ManDupDfs) on itc_ctl_check in the
# hierarchical flow, so the whole block maps with the area script; every unit keeps the speed script
export ABC_AREA ?= 1
endif
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# the delay line has 5,768 ports, and at 45% its die edge holds only 5,252 pins
ifeq ($(DESIGN_NAME),itc_acq_line)
export CORE_UTILIZATION ?= 35
endif
# the flow repairs hold at WC only, and at BC the write data of the survivor macros fell 17 ps short
ifeq ($(DESIGN_NAME),itc_dem)
export HOLD_SLACK_MARGIN ?= 40
endif
# Hold repair at the result inputs crowds the cells beside the ports, and global routing at the
# platform's adjustment of 0.25 ended with 546 overflows there. Detailed routing has the room.
ifeq ($(DESIGN_NAME),itc_ctl)
export PRE_GLOBAL_ROUTE_TCL ?= $(SYN_DIR)grt_adjust.tcl
export GRT_LAYER_ADJUSTMENT ?= 0.10
endif
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1
export VERILOG_DEFINES = -D ITC_ASAP7_MACROS
