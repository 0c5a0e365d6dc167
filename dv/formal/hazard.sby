[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --no-synthesis-define -I . wf_cfg_formal_pkg.sv wf_pkg.sv wf_rr_arb.sv wf_req_fifo.sv wf_hazard_cam.sv wf_wait_queue.sv wf_req_ingress.sv hazard_fv.sv --top wf_hazard_fv
prep -top wf_hazard_fv

[files]
rtl/wf_assert.svh
dv/formal/wf_cfg_formal_pkg.sv
rtl/wf_pkg.sv
rtl/wf_rr_arb.sv
rtl/wf_req_fifo.sv
rtl/wf_hazard_cam.sv
rtl/wf_wait_queue.sv
rtl/wf_req_ingress.sv
dv/formal/hazard_fv.sv
