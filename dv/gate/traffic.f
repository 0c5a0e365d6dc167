+incdir+dv/tb
+define+WF_TB_NETLIST
dv/tb/wf_tb_pkg.sv
dv/tb/wf_tb.sv
dv/model/wf_ref_model.c
