`verilator_config

// Both build packages declare wf_cfg_pkg, and a build's file list names exactly one of them.
lint_off -rule DECLFILENAME -file "*rtl/wf_cfg_*_pkg.sv"

// The address field functions take a whole address and return some of its bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wf_pkg.sv" -match "Bits of function variable*"

// The synchronizer's last flop clears the slice asynchronously and is also the data of its own chain.
// Every other module's rst_ni is both the asynchronous clear of its flops and the disable of its
// concurrent assertions, which Verilator counts as a synchronous use of the same net.
lint_off -rule SYNCASYNCNET -file "*rtl/wf_*.sv"

// The L2 imports the fabric's flits and widths from the shared packages and leaves the home
// node's own sizes and records unused.
lint_off -rule UNUSEDPARAM -file "*rtl/wf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wf_cfg_*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/wf_l2_pkg.sv" -match "Bits of function variable*"
lint_off -rule SYNCASYNCNET -file "*rtl/l2/wf_*.sv"
