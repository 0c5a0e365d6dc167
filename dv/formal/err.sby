[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --no-synthesis-define -I . wf_cfg_small_pkg.sv wf_pkg.sv wf_err_merge.sv wf_err_lost.sv wf_err_log.sv wf_rcv_count.sv err_fv.sv --top wf_err_fv
prep -top wf_err_fv

[files]
rtl/wf_assert.svh
rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
rtl/wf_err_merge.sv
rtl/wf_err_lost.sv
rtl/wf_err_log.sv
rtl/wf_rcv_count.sv
dv/formal/err_fv.sv
