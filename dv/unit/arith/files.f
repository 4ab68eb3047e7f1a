rtl/atw_rr_arb.v
dv/checkers/atw_rr_arb_chk.sv
rtl/atw_arith.v
dv/checkers/atw_arith_chk.sv
dv/unit/arith/tb_arith.sv
