[tasks]
flops_d4
flops_d5
ram_d4
ram_d8

[options]
mode prove

[engines]
abc pdr

[script]
flops_d4: read_slang atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=4
flops_d5: read_slang atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=5
ram_d4: read_slang -D ATW_RAM_FLOPS atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=1025 -G DEPTH=4
ram_d8: read_slang -D ATW_RAM_FLOPS atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=513 -G DEPTH=8
prep -top atw_fifo_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_fifo.v
../../rtl/atw_ram_2p.v
atw_fifo_fv.sv
