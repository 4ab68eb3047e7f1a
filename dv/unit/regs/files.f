rtl/atw_regs.v
dv/checkers/atw_regs_chk.sv
dv/unit/regs/tb_regs.sv
