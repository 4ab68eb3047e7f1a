# Atwater-PTP synthesis, small build

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Two ports, one domain, FIFO depth 8
export VERILOG_TOP_PARAMS = NUM_PORTS 2 NUM_DOMAINS 1 FIFO_DEPTH 8

# SRAM macros that atw_ram_1p and atw_ram_2p choose at this size
SRAM_MACROS = RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2
