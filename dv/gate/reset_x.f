dv/gate/wf_reset_x_tb.sv
