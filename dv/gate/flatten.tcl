# Flat netlist for Verilator

yosys -import

set netlist $::env(GATE_NETLIST)
set sram_lib_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# Read the cell functions, so each cell becomes logic that Verilator can build
read_liberty -ignore_miss_func $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

# Keep the SRAM macros as black boxes, so their simulation models take their place
set file [open $netlist]
set macros [lsort -unique [regexp -all -inline {RM_IHPSG13_\w+} [read $file]]]
close $file
foreach macro $macros {
    read_liberty -lib $sram_lib_dir/${macro}_typ_1p20V_25C.lib
}

# Flatten the netlist and stop on a cell that kept no logic
read_verilog $netlist
hierarchy -check -top atw_ptp
flatten
select -assert-none t:sg13g2_*

# Drop the names of the flattened cell pins, because they more than doubled
# the text, and Verilator took over 7 GB to read it
opt_clean -purge
tee -q -o $::env(GATE_REPORTS)/flat_stat.txt stat
write_verilog -noattr $::env(GATE_FLAT)
