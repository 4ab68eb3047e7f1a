rtl/atw_rr_arb.v
rtl/atw_pick_lowest.v
rtl/atw_ram_2p.v
-f dv/models.f
rtl/atw_desc_store.v
dv/checkers/atw_desc_store_chk.sv
dv/unit/desc/tb_desc.sv
