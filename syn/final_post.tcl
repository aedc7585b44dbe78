# Final checks of a layout

set checks_file $::env(REPORTS_DIR)/6_finish_checks.rpt
set checks [open $checks_file w]

# Write the worst slack of each corner
foreach corner $::env(CORNERS) {
    puts $checks [format "setup_ws %s %.1f" $corner [worst_slack -max -corner $corner]]
    puts $checks [format "hold_ws %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Count signal nets that join two pins or more and have no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $checks "unrouted_nets $unrouted"

# Write the worst rst_n slack of each corner
if {[llength [get_ports -quiet rst_n]] > 0} {
    foreach corner $::env(CORNERS) {
        foreach {side delay} {setup max hold min} {
            set path [lindex [find_timing_paths -from [get_ports rst_n] -path_delay $delay -corner $corner] 0]
            if {$path eq ""} {
                puts $checks "reset_${side}_ws $corner none"
            } else {
                puts $checks [format "reset_%s_ws %s %.1f" $side $corner [get_property $path slack]]
            }
        }
    }
}
close $checks

# Report the rst_n paths on extracted wires
if {[llength [get_ports -quiet rst_n]] > 0} {
    foreach corner $::env(CORNERS) {
        report_checks -from [get_ports rst_n] -path_delay min_max -corner $corner \
            -format full_clock_expanded -digits 1 >> $::env(REPORTS_DIR)/6_finish_reset.rpt
    }
}
puts "final checks: $checks_file"
