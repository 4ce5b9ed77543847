`verilator_config

// coverage is measured on the RTL only; cover properties and covergroup bins of the testbench are still counted
coverage_off -file "*/dv/*"
