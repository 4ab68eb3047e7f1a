# Atwater-PTP synthesis, default build

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ATW_ROOT := $(abspath $(SYN_DIR)/..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export DESIGN_NAME = atw_ptp
export DESIGN_NICKNAME = atw_ptp
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(ATW_ROOT)/,$(shell cat $(ATW_ROOT)/rtl/atw.f))
export VERILOG_INCLUDE_DIRS = $(ATW_ROOT)/rtl
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map each unit with its own ABC run, because one ABC run on the flat design
# did not finish in an hour
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

# Use the ABC area script, because the speed script took several minutes per
# unit and would need hours for the whole design
export ABC_AREA = 1

# SRAM macros behind atw_ram_1p and atw_ram_2p, one entry per macro in use
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
