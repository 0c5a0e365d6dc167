rtl/wf_cfg_small_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/l2/wf_l2_pkg.sv
rtl/wf_credit_counter.sv
rtl/wf_fifo.sv
rtl/wf_plru.sv
rtl/wf_ram_1p.sv
rtl/wf_ram_1r1w.sv
rtl/wf_rr_arb.sv
rtl/wf_rst_sync.sv
rtl/wf_secded_dec.sv
rtl/wf_secded_enc.sv
rtl/l2/wf_l2_core_req_age.sv
rtl/l2/wf_l2_core_req_walk.sv
rtl/l2/wf_l2_core_req.sv
rtl/l2/wf_l2_tag_bank.sv
rtl/l2/wf_l2_tag_decode.sv
rtl/l2/wf_l2_tag_bypass.sv
rtl/l2/wf_l2_tag_decide.sv
rtl/l2/wf_l2_tag_pipe.sv
rtl/l2/wf_l2_mshr_entry.sv
rtl/l2/wf_l2_mshr.sv
rtl/l2/wf_l2_wb_buffer.sv
rtl/l2/wf_l2_snoop.sv
rtl/l2/wf_l2_data_bank.sv
rtl/l2/wf_l2_data_out.sv
rtl/l2/wf_l2_data.sv
rtl/l2/wf_l2_ras_log.sv
rtl/l2/wf_l2_ras.sv
rtl/l2/wf_l2.sv
