+incdir+dv/tb
dv/tb/wf_tb_pkg.sv
dv/tb/wf_tb.sv
dv/tb/wf_tb_race_cover.sv
dv/tb/wf_tb_cover.sv
dv/tb/wf_tb_cover_filter.sv
dv/model/wf_ref_model.c
