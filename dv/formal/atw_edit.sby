[tasks]
framing

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I. atw_crc32_16.v atw_edit_regs.v atw_edit_rate.v atw_edit_calc.v atw_edit.v atw_edit_fv.sv --top atw_edit_fv
prep -top atw_edit_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/atw_defs.vh
../../rtl/atw_crc32_16.v
../../rtl/atw_edit_regs.v
../../rtl/atw_edit_rate.v
../../rtl/atw_edit_calc.v
../../rtl/atw_edit.v
atw_edit_fv.sv
