# Atwater-PTP unit layout, one unit per run (UNIT=<module>, SIZE=default|small|large)

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ATW_ROOT := $(abspath $(SYN_DIR)/..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

ifeq ($(strip $(UNIT)),)
  $(error give the unit to lay out, for example UNIT=atw_mon)
endif
SIZE ?= default

# Size of the build the unit is cut from
ifeq ($(SIZE),default)
  UNIT_PORTS = 4
  UNIT_DOMAINS = 4
  UNIT_FIFO_DEPTH = 16
else ifeq ($(SIZE),small)
  UNIT_PORTS = 2
  UNIT_DOMAINS = 1
  UNIT_FIFO_DEPTH = 8
else ifeq ($(SIZE),large)
  UNIT_PORTS = 8
  UNIT_DOMAINS = 4
  UNIT_FIFO_DEPTH = 64
else
  $(error SIZE must be default, small or large)
endif

# Parameters of each unit as atw_ptp sets them
MUL_EDIT0 := $(shell sed -n 's/^`define ATW_MUL_EDIT0 *\([0-9]*\).*/\1/p' $(ATW_ROOT)/rtl/atw_defs.vh)
NUM_DIV := $(shell sed -n 's/^`define ATW_NUM_DIV *\([0-9]*\).*/\1/p' $(ATW_ROOT)/rtl/atw_defs.vh)
PORTS_DOMAINS_FIFO = NUM_PORTS $(UNIT_PORTS) NUM_DOMAINS $(UNIT_DOMAINS) FIFO_DEPTH $(UNIT_FIFO_DEPTH)
PORTS_DOMAINS = NUM_PORTS $(UNIT_PORTS) NUM_DOMAINS $(UNIT_DOMAINS)
UNIT_PARAMS_atw_port = $(PORTS_DOMAINS_FIFO)
UNIT_PARAMS_atw_regs = $(PORTS_DOMAINS_FIFO)
UNIT_PARAMS_atw_io = $(PORTS_DOMAINS_FIFO)
UNIT_PARAMS_atw_sync = $(PORTS_DOMAINS)
UNIT_PARAMS_atw_bmca = $(PORTS_DOMAINS)
UNIT_PARAMS_atw_trace = $(PORTS_DOMAINS)
UNIT_PARAMS_atw_pdelay = NUM_PORTS $(UNIT_PORTS)
UNIT_PARAMS_atw_clk = NUM_DOMAINS $(UNIT_DOMAINS)
UNIT_PARAMS_atw_servo = NUM_DOMAINS $(UNIT_DOMAINS)
UNIT_PARAMS_atw_mon = NUM_DOMAINS $(UNIT_DOMAINS)
UNIT_PARAMS_atw_arith = NUM_MUL $(shell expr $(MUL_EDIT0) + $(UNIT_PORTS)) NUM_DIV $(NUM_DIV)
ifeq ($(origin UNIT_PARAMS_$(UNIT)),undefined)
  $(error $(UNIT) is not a unit of atw_ptp)
endif

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export FLOW_VARIANT = $(SIZE)
export PLATFORM = ihp-sg13g2
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))

export VERILOG_FILES = $(addprefix $(ATW_ROOT)/,$(shell cat $(ATW_ROOT)/rtl/atw.f))
export VERILOG_INCLUDE_DIRS = $(ATW_ROOT)/rtl
export SDC_FILE = $(SYN_DIR)/unit.sdc

# Synthesis as in syn/config.mk
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export ABC_AREA = 1

# SRAM macros behind atw_ram_1p and atw_ram_2p
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# Time every step at the slow and the fast corner
export CORNERS = slow fast

# Leave the power ring 20 um inside the die
# atw_mon, atw_arith and atw_regs were laid out at 40 % and 0.60. At those
# settings the detailed router left 38,000 to 54,000 violations after its
# first iteration on atw_servo, atw_clk and atw_trace, mostly Metal2 spacing
# and shorts at cell pins, so every other unit is spread out further.
ifneq ($(filter $(UNIT),atw_mon atw_arith atw_regs),)
  export CORE_UTILIZATION ?= 40
  export PLACE_DENSITY ?= 0.60
else
  export CORE_UTILIZATION ?= 32
  export PLACE_DENSITY ?= 0.42
endif
export CORE_MARGIN = 20
export PDN_TCL = $(SYN_DIR)/pnr_pdn.tcl

# Skip decap cells in the fill, because they break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Repair hold with margin for the fast corner. At 0.2 ns the outputs of
# atw_arith ended 11 ps short at the fast corner after extraction, because the
# repair before detailed routing sees a longer clock insertion than the routed
# tree gives.
export HOLD_SLACK_MARGIN = 0.35
export TNS_END_PERCENT = 100

# Most outputs of the register bus come straight from flops, so its hold
# repair needs more buffers than the resizer allows by default (20 % of the
# instances). Repair its hold after clock tree synthesis without that limit.
ifeq ($(UNIT),atw_regs)
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL = $(SYN_DIR)/pnr_regs_hold.tcl
endif

# Clock the request flop of each client from the first clock buffer
# (syn/pnr_request_clock.tcl)
REQUEST_PORTS_atw_port = mul_req_valid
REQUEST_PORTS_atw_pdelay = mul_req_valid div_req_valid
REQUEST_PORTS_atw_sync = mul_req_valid
REQUEST_PORTS_atw_servo = mul_req_valid
REQUEST_PORTS_atw_io = div_req_valid
ifneq ($(REQUEST_PORTS_$(UNIT)),)
  export REQUEST_PORTS = $(REQUEST_PORTS_$(UNIT))
  export POST_CTS_TCL = $(SYN_DIR)/pnr_request_clock.tcl
endif

# Time the reset net once placement has buffered it
export POST_FLOORPLAN_TCL = $(SYN_DIR)/pnr_post_floorplan.tcl

# Count the routed nets and time each corner after extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_final_report.tcl
