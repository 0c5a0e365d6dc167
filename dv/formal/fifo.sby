[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --no-synthesis-define -I . wf_cfg_small_pkg.sv wf_pkg.sv wf_fifo.sv wf_req_fifo.sv fifo_fv.sv --top wf_fifo_fv
prep -top wf_fifo_fv

[files]
rtl/wf_assert.svh
rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
rtl/wf_fifo.sv
rtl/wf_req_fifo.sv
dv/formal/fifo_fv.sv
