dv/checkers/atw_smp_pkg.sv
dv/checkers/atw_servo_chk.sv
dv/checkers/atw_trace_chk.sv
dv/checkers/atw_fifo_chk.sv
dv/checkers/atw_regs_chk.sv
dv/checkers/atw_bmca_chk.sv
dv/checkers/atw_rr_arb_chk.sv
dv/checkers/atw_arith_chk.sv
dv/checkers/atw_clk_chk.sv
dv/checkers/atw_pdelay_chk.sv
dv/checkers/atw_sync_chk.sv
dv/checkers/atw_eng_front_chk.sv
dv/checkers/atw_io_chk.sv
dv/checkers/atw_port_rx_chk.sv
dv/checkers/atw_desc_store_chk.sv
dv/checkers/atw_tsu_chk.sv
dv/checkers/atw_mon_chk.sv
dv/checkers/atw_port_tx_chk.sv
dv/checkers/atw_edit_chk.sv
dv/checkers/atw_smp_mon.sv
dv/checkers/atw_tx_store_chk.sv
dv/checkers/atw_count_store_chk.sv
