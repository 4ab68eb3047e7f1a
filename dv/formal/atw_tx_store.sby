[tasks]
slots
data

[options]
mode prove

[engines]
abc pdr

[script]
# A small memory: 2 engines, 3 lines, 4 slots of 4 words of 2 bits, set in
# place of the shared definitions. The macro path of the RAM wrapper runs on a
# one-row model of the SRAM macro.
slots: read_slang -G CHECK_DATA=0 -D ATW_DEFS_VH -D ATW_NUM_ENGINES=2 -D ATW_NUM_TXQ=3 -D ATW_TXB_SLOTS=4 -D ATW_TXB_SLOT_W=2 -D ATW_TXB_WORDS=4 -D ATW_TXB_INDEX_W=2 -D ATW_TXB_DATA_W=2 -D ATW_BWR_W=8 -D ATW_W_DATA=1:0 -D ATW_W_INDEX=3:2 -D ATW_W_LINE=6:4 -D ATW_W_LAST=7 atw_pick_lowest.v atw_ram_2p.v atw_sram_2p_64x32_fv.v atw_tx_store.v atw_tx_store_fv.sv --top atw_tx_store_fv
data: read_slang -G CHECK_DATA=1 -D ATW_DEFS_VH -D ATW_NUM_ENGINES=2 -D ATW_NUM_TXQ=3 -D ATW_TXB_SLOTS=4 -D ATW_TXB_SLOT_W=2 -D ATW_TXB_WORDS=4 -D ATW_TXB_INDEX_W=2 -D ATW_TXB_DATA_W=2 -D ATW_BWR_W=8 -D ATW_W_DATA=1:0 -D ATW_W_INDEX=3:2 -D ATW_W_LINE=6:4 -D ATW_W_LAST=7 atw_pick_lowest.v atw_ram_2p.v atw_sram_2p_64x32_fv.v atw_tx_store.v atw_tx_store_fv.sv --top atw_tx_store_fv
prep -top atw_tx_store_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_pick_lowest.v
../../rtl/atw_ram_2p.v
../../rtl/atw_tx_store.v
atw_sram_2p_64x32_fv.v
atw_tx_store_fv.sv
