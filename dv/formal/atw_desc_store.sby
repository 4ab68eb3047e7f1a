[tasks]
small
data

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# A small store: 8 slots, 2 descriptors per class, words of 3, 4 and 2 beats
# of 2 bits, set in place of the shared definitions. The macro path of the RAM
# wrapper runs on a one-row model of the SRAM macro.
small: read_slang -D ATW_DEFS_VH -D ATW_EPOCH_W=2 -D ATW_DOM_W=1 -D ATW_NUM_CLASSES=3 -D ATW_CLASS_PDELAY=0 -D ATW_CLASS_SYNC=1 -D ATW_CLASS_ANNOUNCE=2 -D ATW_CLASS_FIFO_DEPTH=2 -D ATW_DESC_WORD_W=2 -D ATW_DESC_SLOTS=8 -D ATW_DESC_SLOT_W=3 -D ATW_DESC_STRIDE_W=2 -D ATW_DESC_MAX_W=8 -D ATW_DP_WORDS=3 -D ATW_DS_WORDS=4 -D ATW_DA_WORDS=2 atw_pick_lowest.v atw_rr_arb.v atw_ram_2p.v atw_sram_2p_64x32_fv.v atw_desc_store.v atw_desc_store_fv.sv --top atw_desc_store_fv -G CHECK_DATA=0
data: read_slang -D ATW_DEFS_VH -D ATW_EPOCH_W=2 -D ATW_DOM_W=1 -D ATW_NUM_CLASSES=3 -D ATW_CLASS_PDELAY=0 -D ATW_CLASS_SYNC=1 -D ATW_CLASS_ANNOUNCE=2 -D ATW_CLASS_FIFO_DEPTH=2 -D ATW_DESC_WORD_W=2 -D ATW_DESC_SLOTS=8 -D ATW_DESC_SLOT_W=3 -D ATW_DESC_STRIDE_W=2 -D ATW_DESC_MAX_W=8 -D ATW_DP_WORDS=3 -D ATW_DS_WORDS=4 -D ATW_DA_WORDS=2 atw_pick_lowest.v atw_rr_arb.v atw_ram_2p.v atw_sram_2p_64x32_fv.v atw_desc_store.v atw_desc_store_fv.sv --top atw_desc_store_fv -G CHECK_DATA=1
prep -top atw_desc_store_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_pick_lowest.v
../../rtl/atw_rr_arb.v
../../rtl/atw_ram_2p.v
../../rtl/atw_desc_store.v
atw_sram_2p_64x32_fv.v
atw_desc_store_fv.sv
