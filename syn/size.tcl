# Generic-gate size of each module

yosys -import

# Read the canonicalized design
read_rtlil $::env(SYN_RESULTS)/1_1_yosys_canonicalize.rtlil
hierarchy -check -top atw_ptp

# Record word-level cells before they are mapped
synth -top atw_ptp -run :fine
tee -q -o $::env(SYN_REPORTS)/size_coarse.json stat -width -json

# List multipliers, dividers and inferred memories with their source lines
set report [open $::env(SYN_REPORTS)/size_wide.txt w]
foreach type {$macc_v2 $mem_v2 $div $mod $divfloor $modfloor} {
    set cells [tee -q -s result.string select -list t:$type]
    foreach path [split [string trim $cells] "\n"] {
        if {$path eq ""} {
            continue
        }
        set slash [string first "/" $path]
        set module [string range $path 0 [expr {$slash - 1}]]
        set cell [string range $path [expr {$slash + 1}] end]
        set depth 1
        set products 0
        if {$type eq "\$mem_v2"} {
            set width [rtlil::get_param -uint $module $cell WIDTH]
            set depth [rtlil::get_param -uint $module $cell SIZE]
        } else {
            set width [rtlil::get_param -uint $module $cell Y_WIDTH]
        }
        if {$type eq "\$macc_v2"} {
            set products [rtlil::get_param -uint $module $cell NPRODUCTS]
        }
        set source [rtlil::get_attr -string $module $cell src]
        puts $report "$module $type $width $depth $products $source"
    }
}
close $report

# Map to generic gates without ABC
synth -top atw_ptp -run fine:check -noabc
tee -q -o $::env(SYN_REPORTS)/size_gates.json stat -json
