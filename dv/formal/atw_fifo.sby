[tasks]
flops_d4
flops_d5
ram_d4

[options]
flops_d4: mode prove
flops_d5: mode prove
ram_d4: mode bmc
ram_d4: depth 20

[engines]
flops_d4: abc pdr
flops_d5: abc pdr
ram_d4: smtbmc yices

[script]
flops_d4: read_slang atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=4
flops_d5: read_slang atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=4 -G DEPTH=5
ram_d4: read_slang -D ATW_RAM_FLOPS atw_fifo.v atw_ram_2p.v atw_fifo_fv.sv --top atw_fifo_fv -G WIDTH=1025 -G DEPTH=4
prep -top atw_fifo_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_fifo.v
../../rtl/atw_ram_2p.v
atw_fifo_fv.sv
