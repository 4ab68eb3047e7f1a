rtl/atw_fifo.v
rtl/atw_tsu.v
rtl/atw_tsu_rx.v
rtl/atw_tsu_tx.v
rtl/atw_tsu_add.v
rtl/atw_tsu_store.v
rtl/atw_ram_1p.v
-f dv/models.f
dv/checkers/atw_fifo_chk.sv
dv/checkers/atw_tsu_chk.sv
dv/unit/tsu/tb_tsu.sv
