rtl/l2/wf_l2_pkg.sv
rtl/l2/wf_l2_snoop.sv
dv/unit/l2_snoop/tb_l2_snoop.sv
