-f dv/models.f
rtl/atw_rr_arb.v
rtl/atw_pick_lowest.v
rtl/atw_eng_front.v
rtl/atw_sync.v
rtl/atw_sync_seq.v
rtl/atw_sync_calc.v
rtl/atw_sync_tx.v
rtl/atw_tx_stage.v
rtl/atw_interval_step.v
rtl/atw_sync_slave.v
rtl/atw_sync_relay.v
rtl/atw_sync_store.v
rtl/atw_ram_1p.v
dv/models/RM_IHPSG13_1P_64x64_c2_bm_bist.v
rtl/atw_ram_2p.v
rtl/atw_count_store.v
dv/checkers/atw_count_store_chk.sv
rtl/atw_sync_regs.v
rtl/atw_sync_offset.v
dv/checkers/atw_eng_front_chk.sv
dv/checkers/atw_sync_chk.sv
dv/checkers/atw_tx_store_chk.sv
dv/ref/atw_ref_pkg.sv
dv/env/atw_desc_bfm.sv
dv/unit/sync/tb_sync.sv
