`verilator_config
// The testbench keeps its cover points and covergroups but counts no lines or branches.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
