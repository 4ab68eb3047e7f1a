[tasks]
d2
d3

[options]
mode prove

[engines]
abc pdr

[script]
# The flop path of the RAM wrapper stands in for the SRAM macro
d2: read_slang -D ATW_RAM_FLOPS -I. atw_tsu_add.v atw_tsu_rx.v atw_tsu_tx.v atw_ram_1p.v atw_tsu_store.v atw_tsu.v atw_tsu_fv.sv --top atw_tsu_fv -G FIFO_DEPTH=2
d3: read_slang -D ATW_RAM_FLOPS -I. atw_tsu_add.v atw_tsu_rx.v atw_tsu_tx.v atw_ram_1p.v atw_tsu_store.v atw_tsu.v atw_tsu_fv.sv --top atw_tsu_fv -G FIFO_DEPTH=3
prep -top atw_tsu_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_tsu_add.v
../../rtl/atw_tsu_rx.v
../../rtl/atw_tsu_tx.v
../../rtl/atw_ram_1p.v
../../rtl/atw_tsu_store.v
../../rtl/atw_tsu.v
atw_tsu_fv.sv
