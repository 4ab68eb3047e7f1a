[tasks]
d4
d5

[options]
mode prove

[engines]
abc pdr

[script]
# The flop path of the RAM wrapper stands in for the SRAM macro
d4: read_slang -D ATW_RAM_FLOPS atw_ram_1p.v atw_tsu_store.v atw_queue_fv.sv atw_tsu_store_fv.sv --top atw_tsu_store_fv -G WIDTH=4 -G DEPTH=4
d5: read_slang -D ATW_RAM_FLOPS atw_ram_1p.v atw_tsu_store.v atw_queue_fv.sv atw_tsu_store_fv.sv --top atw_tsu_store_fv -G WIDTH=4 -G DEPTH=5
prep -top atw_tsu_store_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_ram_1p.v
../../rtl/atw_tsu_store.v
atw_queue_fv.sv
atw_tsu_store_fv.sv
