[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D ATW_RAM_FLOPS -I @ROOT@/rtl @ROOT@/rtl/atw_crc32_16.v @ROOT@/rtl/atw_rr_arb.v @ROOT@/rtl/atw_pick_lowest.v @ROOT@/rtl/atw_ram_2p.v @ROOT@/rtl/atw_desc_store.v @ROOT@/rtl/atw_rx_parse.v @ROOT@/rtl/atw_port_rx.v @MUTANT@ @HERE@/row_1.sv --top equiv_row_1
prep -top equiv_row_1
flatten
memory_map
setundef -zero
opt_clean
script @HERE@/shared_state.ys
equiv_simple -seq 1
equiv_status -assert
equiv_remove
opt -full
