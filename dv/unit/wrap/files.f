-y dv/models
rtl/atw_ram_1p.v
rtl/atw_ram_2p.v
rtl/atw_fifo.v
rtl/atw_rr_arb.v
dv/checkers/atw_rr_arb_chk.sv
rtl/atw_cdc_sync.v
rtl/atw_crc32_16.v
dv/checkers/atw_fifo_chk.sv
dv/unit/wrap/tb_wrap.sv
