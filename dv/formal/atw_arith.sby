[tasks]
mul3
mul7
mul3_exit
div2
div3

[options]
~mul3_exit: mode prove
~mul3_exit: depth 4
# A request raised in the first cycle after reset, found in 3 cycles
mul3_exit: mode bmc
mul3_exit: depth 8

[engines]
smtbmc yices

[script]
mul3: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=3 -G NUM_DIV=1 -G CHECK_DIV=0
mul7: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=7 -G NUM_DIV=1 -G CHECK_DIV=0
mul3_exit: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=3 -G NUM_DIV=1 -G CHECK_DIV=0 -G QUIET_EXIT=0
div2: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=1 -G NUM_DIV=2 -G CHECK_MUL=0
div3: read_slang -I. atw_rr_arb.v atw_arith.v atw_arith_fv.sv --top atw_arith_fv -G NUM_MUL=1 -G NUM_DIV=3 -G CHECK_MUL=0
prep -top atw_arith_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_rr_arb.v
../../rtl/atw_arith.v
atw_arith_fv.sv
