[tasks]
flops_d4
flops_d5
ram_d4

[options]
mode prove

[engines]
abc pdr

[script]
flops_d4: read_slang atw_fifo.v atw_queue_fv.sv atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=4
flops_d5: read_slang atw_fifo.v atw_queue_fv.sv atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=5
# The RAM variant at 1,025 bits, the least width that selects it at depth 4,
# on the macro path of the RAM wrapper and a few-row model of the SRAM macro.
# Only bits 0 and 1,024 are compared, so the other bits leave the cone.
ram_d4: read_slang atw_ram_2p.v atw_sram_2p_64x32_rows_fv.v atw_fifo.v atw_queue_fv.sv atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=1025 -G DEPTH=4 -G ENDS_ONLY=1
prep -top atw_fifo_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_fifo.v
../../rtl/atw_ram_2p.v
atw_sram_2p_64x32_rows_fv.v
atw_queue_fv.sv
atw_fifo_fv.sv
