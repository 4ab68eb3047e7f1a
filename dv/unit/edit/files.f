rtl/atw_fifo.v
rtl/atw_ram_2p.v
rtl/atw_rr_arb.v
dv/checkers/atw_rr_arb_chk.sv
rtl/atw_crc32_16.v
rtl/atw_arith.v
rtl/atw_tsu.v
rtl/atw_tsu_rx.v
rtl/atw_tsu_tx.v
rtl/atw_tsu_add.v
rtl/atw_pick_lowest.v
rtl/atw_tx_build.v
rtl/atw_tx_store.v
rtl/atw_tx_stage.v
rtl/atw_edit.v
rtl/atw_edit_calc.v
rtl/atw_edit_rate.v
rtl/atw_edit_regs.v
-f dv/models.f
dv/checkers/atw_fifo_chk.sv
dv/checkers/atw_arith_chk.sv
dv/checkers/atw_tsu_chk.sv
dv/checkers/atw_edit_chk.sv
dv/checkers/atw_tx_store_chk.sv
dv/ref/atw_ref_pkg.sv
dv/unit/edit/tb_edit.sv
