`verilator_config
// the package carries constants for both configurations, the register header and the testbench, so no single build reads them all
lint_off -rule UNUSEDPARAM -file "*hfps_pkg.sv"
// assertions sample the asynchronous reset in disable iff, which is not a synchronous use of it
lint_off -rule SYNCASYNCNET
// every unit names its configuration parameter after the package constant it defaults to
lint_off -rule VARHIDDEN -file "*" -match "*'CFG'*"
