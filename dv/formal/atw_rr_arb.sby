[tasks]
n2
n3
n7

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang atw_rr_arb.v atw_rr_arb_fv.sv --top atw_rr_arb_fv -G N=2
n3: read_slang atw_rr_arb.v atw_rr_arb_fv.sv --top atw_rr_arb_fv -G N=3
n7: read_slang atw_rr_arb.v atw_rr_arb_fv.sv --top atw_rr_arb_fv -G N=7
prep -top atw_rr_arb_fv

[files]
../../rtl/atw_rr_arb.v
atw_rr_arb_fv.sv
