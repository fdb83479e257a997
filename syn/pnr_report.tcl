# Summary of one routed module, run inside the flow (make run)
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Parasitics as the flow's final report has them
if {[env_var_exists_and_non_empty RCX_RULES]} {
    set spef $::env(RESULTS_DIR)/6_final.spef
    if {![file exists $spef]} {
        puts "error: no parasitics at $spef"
        exit 1
    }
    read_spef $spef
} else {
    estimate_parasitics -global_routing
}

set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "ENDCAP"} {
        continue
    }
    incr cells
}
puts "summary cells $cells"
report_design_area

set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts "summary unrouted $unrouted"

foreach corner $::env(CORNERS) {
    puts [format "summary setup %s %.1f" $corner [sta::worst_slack -scene $corner -max]]
    puts [format "summary hold %s %.1f" $corner [sta::worst_slack -scene $corner -min]]
}
puts "summary end"
