[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --no-synthesis-define -I . wf_credit_counter.sv credit_fv.sv --top wf_credit_fv
prep -top wf_credit_fv

[files]
rtl/wf_assert.svh
rtl/wf_credit_counter.sv
dv/formal/credit_fv.sv
