-f dv/models.f
rtl/atw_regs.v
rtl/atw_ram_2p.v
rtl/atw_count_store.v
dv/checkers/atw_regs_chk.sv
dv/checkers/atw_count_store_chk.sv
dv/unit/regs/tb_regs.sv
