# Extra rules for the Verilator build of the top-level testbench

# Compile the design, its bound checkers and the assertion sampling at
# OPT_DESIGN, because they take most of the run time. The models stay at
# OPT_FAST.
OPT_DESIGN ?= $(OPT_FAST)
DESIGN_OPT := $(OPT_DESIGN)
DESIGN_OBJS = $(addsuffix .o,$(filter $(VM_PREFIX)_atw_ptp__% $(VM_PREFIX)___024root__%,$(VM_FAST)))
# The overrides are private, because make would otherwise build the
# precompiled header, a prerequisite, at the level of the object that needs it first
$(DESIGN_OBJS): private override OPT_FAST = $(DESIGN_OPT)

# Compile the test sequences of tb_top at OPT_SEQUENCE (-O0), because they
# are half of the generated code and a small part of the run time
OPT_SEQUENCE ?= -O0
SEQUENCE_OPT := $(OPT_SEQUENCE)
TB_SEQUENCE_OBJS = $(addsuffix .o,$(filter $(VM_PREFIX)_tb_top__%,$(VM_FAST)))
$(TB_SEQUENCE_OBJS): private override OPT_FAST = $(SEQUENCE_OPT)

# Start the design objects first, because they are the longest compiles
$(VK_GLOBAL_OBJS) $(TB_SEQUENCE_OBJS): | $(DESIGN_OBJS)

# The precompiled header is built at OPT_FAST, which GCC refuses for another
# level, so these objects read the header itself
ifneq ($(DESIGN_OPT),$(OPT_FAST))
$(DESIGN_OBJS): private override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
endif
ifneq ($(SEQUENCE_OPT),$(OPT_FAST))
$(TB_SEQUENCE_OBJS): private override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
endif
