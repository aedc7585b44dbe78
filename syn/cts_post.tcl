# Reset paths after the clock tree

# Report the worst rst_n paths at each corner
if {[llength [get_ports -quiet rst_n]] > 0} {
    set report_file $::env(REPORTS_DIR)/4_cts_reset.rpt
    foreach corner $::env(CORNERS) {
        report_checks -from [get_ports rst_n] -path_delay min_max -corner $corner \
            -format full_clock_expanded -digits 1 >> $report_file
    }
    puts "reset timing: rst_n paths after the clock tree in $report_file"
}
