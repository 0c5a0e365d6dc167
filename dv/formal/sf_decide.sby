[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS --top wf_sf_decide_fv wf_cfg_small_pkg.sv wf_pkg.sv wf_sharer_codec.sv wf_plru.sv wf_sf_decide.sv sf_decide_fv.sv
prep -top wf_sf_decide_fv

[files]
rtl/wf_assert.svh
rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
rtl/wf_sharer_codec.sv
rtl/wf_plru.sv
rtl/wf_sf_decide.sv
dv/formal/sf_decide_fv.sv
