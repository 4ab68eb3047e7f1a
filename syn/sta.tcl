# Slow-corner setup timing of the synthesized netlist

set results $::env(SYN_RESULTS)
set netlist $results/1_2_yosys.v
set sram_lib_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
set path_count 10
set family_search 3000

# Read the slow-corner libraries of the cells and macros in the netlist
if {![file exists $netlist]} {
    error "sta: netlist $netlist is missing"
}
set file [open $netlist]
set macros [lsort -unique [regexp -all -inline {RM_IHPSG13_\w+} [read $file]]]
close $file
read_liberty $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
    read_liberty $sram_lib_dir/${macro}_slow_1p08V_125C.lib
}
read_verilog $netlist
link_design atw_ptp
read_sdc $::env(SYN_DIR)/constraint.sdc

# Sum cells and area
set stdcell_count 0
set stdcell_area 0.0
set macro_count 0
set macro_area 0.0
foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
        continue
    }
    set lib_cell [get_property $cell liberty_cell]
    set area [get_property $lib_cell area]
    if {[get_property $lib_cell is_memory]} {
        incr macro_count
        set macro_area [expr {$macro_area + $area}]
    } else {
        incr stdcell_count
        set stdcell_area [expr {$stdcell_area + $area}]
    }
}
puts [format "sta: %d standard cells, %.0f um2" $stdcell_count $stdcell_area]
puts [format "sta: %d SRAM macros, %.0f um2" $macro_count $macro_area]

# Give the hierarchical instance that holds a pin
proc pin_unit {pin} {
    set name [get_full_name $pin]
    set slash [string last "/" $name]
    set inside [string last "/" $name [expr {$slash - 1}]]
    if {$inside < 0} {
        return "top"
    }
    return [string range $name 0 [expr {$inside - 1}]]
}

# Name a path family by its end register without bit and generate indices
proc path_family {pin} {
    set name [get_full_name $pin]
    regsub {/[^/]*$} $name "" name
    regsub -all {\[[0-9]+\]} $name "" name
    regsub {\$_.*$} $name "" name
    return $name
}

# Keep the worst path of each family and count its failing endpoints
set families {}
set path_ends [find_timing_paths -path_delay max -group_path_count $family_search \
                   -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
    set path [$path_end path]
    set family [path_family [$path pin]]
    if {![dict exists $families $family]} {
        dict set families $family path_end $path_end
        dict set families $family failing 0
    }
    if {[$path_end slack] < 0} {
        dict set families $family failing [expr {[dict get $families $family failing] + 1}]
    }
}

# List the worst path of the worst families
puts "sta: worst $path_count path families (one line per end register, all bits and ports)"
puts [format "%9s %6s %8s  %-40s %-60s %s" "slack ns" "depth" "failing" "start" "end" "units"]
foreach family [lrange [dict keys $families] 0 [expr {$path_count - 1}]] {
    set path_end [dict get $families $family path_end]
    set path [$path_end path]
    set start_pin [[$path start_path] pin]
    set units {}
    set depth 0
    foreach pin [lreverse [$path pins]] {
        if {[get_property $pin is_port]} {
            continue
        }
        set unit [pin_unit $pin]
        if {[lsearch -exact $units $unit] < 0} {
            lappend units $unit
        }
        if {[get_property $pin direction] eq "output"} {
            incr depth
        }
    }

    # Leave the launching flip-flop out of the depth
    if {![get_property $start_pin is_port]} {
        incr depth -1
    }
    puts [format "%9s %6d %8d  %-40s %-60s %s" [sta::format_time [$path_end slack] 3] $depth \
              [dict get $families $family failing] [get_full_name $start_pin] \
              [get_full_name [$path pin]] [join $units ", "]]
}

report_checks -path_delay max -group_path_count 1 -format full_clock_expanded -fields {fanout cap slew}

# Summarize the setup result
set endpoints [sta::endpoint_count]
set failing [sta::endpoint_violation_count max]
set worst [sta::format_time [sta::worst_slack_cmd max] 3]
set total [sta::format_time [sta::total_negative_slack_cmd max] 3]
puts "sta: worst setup slack $worst ns, total negative slack $total ns,\
      $failing of $endpoints endpoints failing at 80 MHz, slow corner"
