# read after the build for the reset budget: recovery at the reset pins is timed from here on
unset_path_exceptions -to [all_registers -async_pins]
