rtl/wf_cfg_large_pkg.sv
rtl/wf_pkg.sv
