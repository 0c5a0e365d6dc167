rtl/wf_ram_1p.sv
rtl/wf_secded_pkg.sv
rtl/wf_secded_enc.sv
rtl/wf_secded_dec.sv
rtl/wf_sharer_codec.sv
rtl/wf_plru.sv
rtl/wf_sf_bank.sv
rtl/wf_sf_bypass.sv
rtl/wf_sf_decode.sv
rtl/wf_sf_decide.sv
rtl/wf_sf_encode.sv
rtl/wf_sf_pipeline.sv
dv/unit/sf_pipeline/tb_sf_pipeline.sv
