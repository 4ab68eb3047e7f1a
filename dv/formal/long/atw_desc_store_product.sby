[tasks]
slots

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The store at the sizes of rtl/atw_defs.vh: 16 slots, 4 descriptors per
# class, words of 7, 10 and 5 beats of 64 bits. The data checks are left
# out, so the RAM leaves the cone and its flop path stands in for the macro.
slots: read_slang -D ATW_RAM_FLOPS -I. atw_pick_lowest.v atw_rr_arb.v atw_ram_2p.v atw_desc_store.v atw_desc_store_fv.sv --top atw_desc_store_fv -G CHECK_DATA=0
prep -top atw_desc_store_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/atw_defs.vh
../../../rtl/atw_pick_lowest.v
../../../rtl/atw_rr_arb.v
../../../rtl/atw_ram_2p.v
../../../rtl/atw_desc_store.v
../atw_desc_store_fv.sv
