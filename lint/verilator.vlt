`verilator_config

// package constants also serve the register header and units not in every build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/fb_pkg.sv"

// the stop helpers read only the bits that code the stop
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/fb_pkg.sv" -match "*ctl*"

// the synchronized reset drives the asynchronous resets, and assertions sample it as data
lint_off -rule SYNCASYNCNET -file "*rtl/common/fb_rst_sync.sv"

