rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
