[tasks]
mul3
mul7
div2

[options]
mode prove

[engines]
abc pdr

[script]
mul3: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=3 -G NUM_DIV=1 -G CHECK_DIV=0
mul7: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=7 -G NUM_DIV=1 -G CHECK_DIV=0
div2: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=1 -G NUM_DIV=2 -G CHECK_MUL=0
prep -top atw_arith_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_rr_arb.v
../../rtl/atw_arith.v
atw_arith_fv.sv
