[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D ATW_RAM_FLOPS -I @ROOT@/rtl @ROOT@/rtl/atw_tsu_add.v @ROOT@/rtl/atw_tsu_rx.v @ROOT@/rtl/atw_tsu_tx.v @ROOT@/rtl/atw_ram_1p.v @ROOT@/rtl/atw_tsu_store.v @ROOT@/rtl/atw_tsu.v @MUTANT@ @HERE@/row_26.sv --top equiv_row_26
prep -top equiv_row_26
flatten
memory_map
setundef -zero
opt_clean
script @HERE@/shared_state.ys
equiv_simple -seq 1
equiv_status -assert
equiv_remove
opt -full
