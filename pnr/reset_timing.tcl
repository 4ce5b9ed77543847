# the reset input, and with it recovery and removal at the reset pins, is timed from clock tree
# synthesis on, after placement has buffered it
source [file join [file dirname [info script]] reset_budget.tcl]

set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set_input_delay -max $reset_arrival_max -clock clk $reset_port
  set_input_delay -min $reset_arrival_min -clock clk $reset_port
}
