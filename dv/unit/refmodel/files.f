dv/ref/atw_ref_pkg.sv
dv/env/atw_pcap.sv
dv/unit/refmodel/tb_refmodel.sv
