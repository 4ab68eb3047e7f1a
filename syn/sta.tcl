# Slow-corner setup timing of the synthesized netlist

set results $::env(SYN_RESULTS)
set sram_lib_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# Read the slow-corner libraries and the netlist
read_liberty $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $sram_lib_dir/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib
read_verilog $results/1_2_yosys.v
link_design atw_ptp
read_sdc $::env(SYN_DIR)/constraint.sdc

# Summarize the worst setup paths
report_tns
report_wns

puts "sta: worst setup paths (slack ns, start, end)"
set path_ends [find_timing_paths -path_delay max -group_path_count 400 -endpoint_path_count 1 \
                   -sort_by_slack]
foreach path_end $path_ends {
    set path [$path_end path]
    set start [get_full_name [[$path start_path] pin]]
    set end [get_full_name [$path pin]]
    puts "path [sta::format_time [$path_end slack] 3] $start -> $end"
}

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -fields {fanout cap slew}
