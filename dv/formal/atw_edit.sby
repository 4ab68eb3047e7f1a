[tasks]
framing
length

[options]
framing: mode prove
length: mode bmc
length: depth 32

[engines]
framing: abc pdr
length: smtbmc yices

[script]
framing: read_slang -I. atw_crc32_16.v atw_edit_regs.v atw_edit_rate.v atw_edit_calc.v atw_edit.v atw_edit_fv.sv --top atw_edit_fv -G RESETS=1
length: read_slang -I. atw_crc32_16.v atw_edit_regs.v atw_edit_rate.v atw_edit_calc.v atw_edit.v atw_edit_fv.sv --top atw_edit_fv -G RESETS=0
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
