[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS --top wf_secded_fv wf_cfg_small_pkg.sv wf_pkg.sv wf_secded_pkg.sv wf_secded_enc.sv wf_secded_dec.sv secded_fv.sv
prep -top wf_secded_fv
chformal -remove wf_secded_fv/*.u_*

[files]
rtl/wf_assert.svh
rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
dv/formal/secded_fv.sv
