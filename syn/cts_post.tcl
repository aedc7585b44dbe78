# After the clock tree

# Finish hold repair where the flow's own pass stopped short
# The flow's repair caps its hold buffers at a fifth of the instances,
# which a unit whose inputs go straight into thousands of registers can
# reach long before hold is met.
if {[worst_slack -min] < 0} {
    puts "hold repair: worst hold slack [format %.1f [worst_slack -min]] ps after the flow's repair"
    repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
    detailed_placement
    check_placement -verbose
    puts "hold repair: worst hold slack [format %.1f [worst_slack -min]] ps"
}

# Report the worst rst_n paths at each corner
if {[llength [get_ports -quiet rst_n]] > 0} {
    set report_file $::env(REPORTS_DIR)/4_cts_reset.rpt
    foreach corner $::env(CORNERS) {
        report_checks -from [get_ports rst_n] -path_delay min_max -corner $corner \
            -format full_clock_expanded -digits 1 >> $report_file
    }
    puts "reset timing: rst_n paths after the clock tree in $report_file"
}
