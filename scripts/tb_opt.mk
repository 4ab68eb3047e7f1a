# Extra rules for the Verilator build of the top-level testbench

# Start the test sequences first, because they are the longest compiles
TB_SEQUENCE_OBJS = $(addsuffix .o,$(filter $(VM_PREFIX)_tb_top__%,$(VM_FAST)))
$(VK_GLOBAL_OBJS): | $(TB_SEQUENCE_OBJS)
