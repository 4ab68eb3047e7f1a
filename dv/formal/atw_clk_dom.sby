[tasks]
prove

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I. atw_clk_dom.v atw_clk_adj.v atw_clk_dom_fv.sv --top atw_clk_dom_fv
prep -top atw_clk_dom_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_clk_dom.v
../../rtl/atw_clk_adj.v
atw_clk_dom_fv.sv
