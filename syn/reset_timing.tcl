# Reset timing in layout

# Time rst_n through its buffer tree from here on
# Placement has built the tree by now, so the exception of the SDC, which
# only covers the unbuffered net, is taken back before the clock tree and
# its timing repair.
if {[llength [get_ports -quiet rst_n]] > 0} {
    unset_path_exceptions -from [get_ports rst_n]
    puts "reset timing: rst_n is timed from clock-tree synthesis on"
}
