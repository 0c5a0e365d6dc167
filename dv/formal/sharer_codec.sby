[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top wf_sharer_codec_fv wf_cfg_large_pkg.sv wf_pkg.sv wf_sharer_codec.sv sharer_codec_fv.sv
prep -top wf_sharer_codec_fv
chformal -remove wf_sharer_codec_fv/u_codec.*

[files]
rtl/wf_assert.svh
rtl/wf_cfg_large_pkg.sv
rtl/wf_pkg.sv
rtl/wf_sharer_codec.sv
dv/formal/sharer_codec_fv.sv
