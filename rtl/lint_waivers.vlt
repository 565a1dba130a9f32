`verilator_config
// the package carries range limits and constants that only some builds use
lint_off -rule UNUSEDPARAM -file "*/acb_pkg.sv"
// slice_of folds only the hash bits of the line address
lint_off -rule UNUSEDSIGNAL -file "*/acb_pkg.sv" -match "*line_addr*"
// the synchronizer's flops take the asynchronous reset and feed the synchronous release by design
lint_off -rule SYNCASYNCNET -file "*/acb_rst_sync.sv"
