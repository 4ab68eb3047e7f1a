[tasks]
slots
data

[options]
mode prove
depth 2
# The induction step of the data checks did not finish in 15 minutes
data: timeout 900

[engines]
smtbmc bitwuzla

[script]
# The store at the sizes of rtl/atw_defs.vh: 16 slots, 4 descriptors per
# class, words of 7, 10 and 5 beats of 64 bits. The data checks are left
# out, so the RAM leaves the cone and its flop path stands in for the macro.
slots: read_slang -D ATW_RAM_FLOPS -I. atw_pick_lowest.v atw_rr_arb.v atw_ram_2p.v atw_desc_store.v atw_desc_store_fv.sv --top atw_desc_store_fv -G CHECK_DATA=0
# The same sizes with words of 2 bits in place of 64, set in place of the
# shared definitions, on the macro path of the RAM wrapper and a one-row model
# of the 256-row SRAM macro.
data: read_slang -D ATW_DEFS_VH -D ATW_EPOCH_W=4 -D ATW_DOM_W=2 -D ATW_NUM_CLASSES=3 -D ATW_CLASS_PDELAY=0 -D ATW_CLASS_SYNC=1 -D ATW_CLASS_ANNOUNCE=2 -D ATW_CLASS_FIFO_DEPTH=4 -D ATW_DESC_WORD_W=2 -D ATW_DESC_SLOTS=16 -D ATW_DESC_SLOT_W=4 -D ATW_DESC_STRIDE_W=4 -D ATW_DESC_MAX_W=20 -D ATW_DP_WORDS=7 -D ATW_DS_WORDS=10 -D ATW_DA_WORDS=5 atw_pick_lowest.v atw_rr_arb.v atw_ram_2p.v atw_sram_2p_256x32_fv.v atw_desc_store.v atw_desc_store_fv.sv --top atw_desc_store_fv -G CHECK_DATA=1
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
../atw_sram_2p_256x32_fv.v
../atw_desc_store_fv.sv
