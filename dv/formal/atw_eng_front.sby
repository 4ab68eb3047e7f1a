[tasks]
p2w1
p2j1
p3w3

[options]
mode prove

[engines]
abc pdr

[script]
p2w1: read_slang -I. atw_rr_arb.v atw_eng_front.v atw_eng_front_fv.sv --top atw_eng_front_fv -G NUM_PORTS=2 -G NUM_WORK=1 -G DESC_WORDS=2 -G GRANT_WAIT=1 -G JOB_CYCLES=3
p2j1: read_slang -I. atw_rr_arb.v atw_eng_front.v atw_eng_front_fv.sv --top atw_eng_front_fv -G NUM_PORTS=2 -G NUM_WORK=1 -G DESC_WORDS=3 -G GRANT_WAIT=2 -G JOB_CYCLES=1
p3w3: read_slang -I. atw_rr_arb.v atw_eng_front.v atw_eng_front_fv.sv --top atw_eng_front_fv -G NUM_PORTS=3 -G NUM_WORK=3 -G DESC_WORDS=2 -G GRANT_WAIT=1 -G JOB_CYCLES=2
prep -top atw_eng_front_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_rr_arb.v
../../rtl/atw_eng_front.v
atw_eng_front_fv.sv
