+incdir+dv/l2
dv/l2/wf_l2_tb_pkg.sv
dv/l2/wf_l2_tb.sv
dv/l2/model/wf_l2_ref_model.c
