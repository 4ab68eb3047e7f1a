[tasks]
flops_d4
flops_d5

[options]
mode prove

[engines]
abc pdr

[script]
flops_d4: read_slang atw_fifo.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=4
flops_d5: read_slang atw_fifo.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=5
prep -top atw_fifo_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_fifo.v
atw_fifo_fv.sv
