[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --no-synthesis-define -I . wf_cfg_formal_pkg.sv wf_pkg.sv wf_snp_pkg.sv wf_snp_rsp_check.sv wf_trk_progress.sv wf_trk_entry.sv trk_progress_fv.sv --top wf_trk_progress_fv
prep -top wf_trk_progress_fv

[files]
rtl/wf_assert.svh
dv/formal/wf_cfg_formal_pkg.sv
rtl/wf_pkg.sv
rtl/wf_snp_pkg.sv
rtl/wf_snp_rsp_check.sv
rtl/wf_trk_progress.sv
rtl/wf_trk_entry.sv
dv/formal/trk_progress_fv.sv
