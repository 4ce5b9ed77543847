set clock_period 1876
set io_max [expr {0.2 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# the reset input only reaches the synchronizer, whose release is re-timed inside
set_input_delay -max $io_max -clock clk [get_ports rst_ni]
set_input_delay -min $io_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# The synchronized reset stays untimed while the block is built. Timed, it let synthesis join
# registered copies of one value in different units, such as the DMA's copy of the array counts
# with the command processor's. make synth times recovery at every reset pin after the build
# (fb_top_reset.sdc), and the unit layouts time recovery and removal behind each rst_ni.
set_false_path -to [all_registers -async_pins]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
