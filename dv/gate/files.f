--x-initial unique
--timescale 1ns/1ps
-Idv/env
-Idv
-f dv/models.f
dv/checkers/atw_smp_pkg.sv
dv/ref/atw_ref_pkg.sv
dv/env/atw_pcap.sv
dv/env/atw_regs_pkg.sv
dv/env/atw_model_pkg.sv
dv/env/atw_storm_pkg.sv
dv/env/atw_storm_hold_pkg.sv
dv/env/atw_dut_if.sv
dv/env/atw_bfm_pkg.sv
dv/tb/tb_top.sv
