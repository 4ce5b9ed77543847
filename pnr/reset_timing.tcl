# the reset input, and with it recovery and removal at the reset pins, is timed from clock tree
# synthesis on, after placement has buffered it
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set_input_delay -max [expr {0.2 * 1876}] -clock clk $reset_port
  set_input_delay -min 100 -clock clk $reset_port
}
