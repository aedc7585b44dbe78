# Clock pin of sfj_win

# Keep the clock pin at the middle of the bottom edge
# Left to itself the pin placer put it in a corner, and the clock tree was
# then 371 ps deep at the slow corner, against 289 ps from mid-edge.
set_io_pin_constraint -pin_names {clk} -region bottom:100-116
puts "pins: clk held to the middle of the bottom edge"
