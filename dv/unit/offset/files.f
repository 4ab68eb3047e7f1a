rtl/atw_sync_offset.v
dv/unit/offset/tb_offset.sv
