# Hold repair past the buffer limit

# Finish hold repair with no cap on buffers, then place the new cells
# The repair of the clock-tree step stops once its buffers reach a fifth of
# the cells. A unit whose registered inputs all miss hold by the depth of its
# tree needs several buffers per input bit, more than that limit allows.
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
log_cmd detailed_placement
check_placement -verbose

# Report the reset paths as every unit does
source [file join [file dirname [info script]] cts_post.tcl]
