rtl/atw_rr_arb.v
rtl/atw_ram_1p.v
-f dv/models.f
rtl/atw_ram_2p.v
rtl/atw_count_store.v
dv/checkers/atw_count_store_chk.sv
rtl/atw_bmca_regs.v
rtl/atw_bmca_cmp.v
rtl/atw_bmca_qual.v
rtl/atw_bmca_rx.v
rtl/atw_bmca_tx.v
rtl/atw_tx_stage.v
rtl/atw_bmca.v
dv/checkers/atw_bmca_chk.sv
dv/checkers/atw_tx_store_chk.sv
dv/ref/atw_ref_pkg.sv
dv/env/atw_desc_bfm.sv
dv/unit/bmca/tb_bmca.sv
