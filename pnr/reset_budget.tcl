# Arrival of the synchronized reset at the rst_ni of every laid-out unit, in ps after the clock
# edge. The synchronizer is a register on the same clock, so it cannot change the reset earlier
# than the edge, and make synth holds its latest arrival under the maximum.
set reset_arrival_min 0
set reset_arrival_max [expr {0.4 * 1876}]
