[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --no-synthesis-define -I . wf_cfg_small_pkg.sv wf_pkg.sv wf_rcv_queue.sv rcv_queue_fv.sv --top wf_rcv_queue_fv
prep -top wf_rcv_queue_fv

[files]
rtl/wf_assert.svh
rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
rtl/wf_rcv_queue.sv
dv/formal/rcv_queue_fv.sv
