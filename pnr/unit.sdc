set clock_period 1876
set io_max [expr {0.2 * $clock_period}]
set hold_uncertainty 20
# a neighbouring unit launches its inputs from the same clock tree, after its own insertion delay
# and clock-to-output time, so the minimum input delay counts both instead of an ideal launch
set input_min 100
# Every output feeds such an input of the next unit, so it must hold that promise itself. With the
# hold uncertainty added back, no output may change earlier than input_min after the clock.
set output_min [expr {$hold_uncertainty - $input_min}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# data pins only; the reset input gets its delays once the layout has buffered it
set data_inputs [list]
foreach port [get_ports -quiet *] {
  set name [get_name $port]
  if {[get_property $port direction] eq "input" && $name ne "clk_i" && $name ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
