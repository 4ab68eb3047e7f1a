rtl/atw_clk_dom.v
rtl/atw_clk_adj.v
rtl/atw_clk.v
dv/checkers/atw_clk_chk.sv
dv/unit/clk/tb_clk.sv
