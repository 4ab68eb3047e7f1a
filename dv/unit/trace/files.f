rtl/atw_fifo.v
rtl/atw_rr_arb.v
rtl/atw_ram_1p.v
-f dv/models.f
rtl/atw_trace.v
dv/checkers/atw_fifo_chk.sv
dv/checkers/atw_trace_chk.sv
dv/unit/trace/tb_trace.sv
