# Setup timing of a synthesized design at the slow corner, grouped by unit
# Environment: LG_NETLIST (one netlist, or several that link into LG_TOP), LG_TOP, LG_SDC, LG_LEFS, LG_LIBS, LG_UNITS, LG_REPORT
# and LG_BUFFER (1 to buffer high-fanout nets with repair_design first).
foreach lef $::env(LG_LEFS) {
    read_lef $lef
}
foreach lib $::env(LG_LIBS) {
    read_liberty $lib
}
foreach netlist $::env(LG_NETLIST) {
    read_verilog $netlist
}
link_design $::env(LG_TOP)
read_sdc $::env(LG_SDC)

# The synthesized netlist has no buffer trees, so a register that drives
# thousands of pins shows a slope no layout would leave. With LG_BUFFER set
# we insert the buffers that placement would and time the result with
# ideal wires. Without a placement only gain-based buffering
# (-pre_placement) adds buffers, and a net that leaves a hierarchical
# module's logic for its submodules needs them. repair_design leaves a net
# driven by an input port as it is, so each input first gets the buffer that
# the layout flow puts on its ports. Without it rst_n drove 510 pins of
# lg_reduce straight from the port, with a slope of 1.6 ns.
if {$::env(LG_BUFFER)} {
    set_dont_use $::env(LG_DONT_USE)
    buffer_ports -inputs
    repair_design -pre_placement
}

set report [open $::env(LG_REPORT) w]
puts $report "netlist $::env(LG_NETLIST)"
puts $report "top $::env(LG_TOP)"
puts $report "constraints $::env(LG_SDC)"
puts $report "libraries [llength $::env(LG_LIBS)] files, corner slow (SS)"
puts $report "buffered $::env(LG_BUFFER)"
puts $report "wires ideal (no placement)"

# One path group per unit, by the instance names that flattening keeps
# (unit.name) or, where the units were linked from netlists of their own,
# by the hierarchy (unit/name)
set groups {}
foreach unit $::env(LG_UNITS) {
    set cells [get_cells -quiet "${unit}.*"]
    if {[llength $cells] == 0} {
        set cells [get_cells -quiet -hierarchical "${unit}/*"]
    }
    if {[llength $cells] == 0} {
        puts $report "unit $unit cells 0"
        continue
    }
    group_path -name $unit -to $cells
    lappend groups $unit
    puts $report "unit $unit cells [llength $cells]"
}
close $report

# Endpoints outside every unit stay in the clock's own group
foreach clock [all_clocks] {
    lappend groups [get_name $clock]
}

# Worst slack and failing endpoints of each unit. The count stops at
# LG_MAX_ENDPOINTS (default 100,000) to bound memory on the whole engine,
# and a count that reaches it is printed with a plus sign.
set max_endpoints 100000
if {[info exists ::env(LG_MAX_ENDPOINTS)]} {
    set max_endpoints $::env(LG_MAX_ENDPOINTS)
}

# Failing endpoints of the paths that the options select
proc failing_endpoints {args} {
    global max_endpoints
    set failing [llength [find_timing_paths {*}$args -path_delay max \
        -group_path_count $max_endpoints -endpoint_path_count 1 -slack_max 0]]
    if {$failing >= $max_endpoints} {
        set failing "${failing}+"
    }
    return $failing
}

# Worst slack in ps over the worst path of each group that the options
# select, or none
proc worst_slack {args} {
    set slack "none"
    foreach path [find_timing_paths {*}$args -path_delay max -group_path_count 1] {
        set path_slack [get_property $path slack]
        if {$slack eq "none" || $path_slack < $slack} {
            set slack $path_slack
        }
    }
    if {$slack ne "none"} {
        set slack [format "%.0f" $slack]
    }
    return $slack
}

foreach unit $groups {
    set failing [failing_endpoints -path_group $unit]
    set slack [worst_slack -path_group $unit]
    set report [open $::env(LG_REPORT) a]
    puts $report "group $unit worst_slack_ps $slack failing_endpoints $failing"
    close $report
}

# Paths from the reset, over every unit
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] == 0} {
    error "no port rst_n in $::env(LG_TOP)"
}
set failing [failing_endpoints -from $reset_port]
set slack [worst_slack -from $reset_port]
set report [open $::env(LG_REPORT) a]
puts $report "reset worst_slack_ps $slack failing_endpoints $failing"
puts $report "\n==== paths from rst_n, the worst of each unit"
close $report
report_checks -from $reset_port -path_delay max -group_path_count 1 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 >> $::env(LG_REPORT)

# The three worst paths of each unit in full
foreach unit $groups {
    set report [open $::env(LG_REPORT) a]
    puts $report "\n==== paths of $unit"
    close $report
    report_checks -path_group $unit -path_delay max -group_path_count 3 \
        -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 >> $::env(LG_REPORT)
}

set report [open $::env(LG_REPORT) a]
puts $report "\n==== whole design"
close $report
report_wns -digits 0 >> $::env(LG_REPORT)
report_tns -digits 0 >> $::env(LG_REPORT)
set report [open $::env(LG_REPORT) a]
puts $report "end of report"
close $report
