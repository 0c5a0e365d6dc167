rtl/wf_cfg_large_pkg.sv
rtl/wf_pkg.sv
rtl/wf_secded_pkg.sv
rtl/wf_snp_pkg.sv
rtl/wf_apb_regs.sv
rtl/wf_credit_counter.sv
rtl/wf_cw_table.sv
rtl/wf_dat_out.sv
rtl/wf_err_inject.sv
rtl/wf_err_log.sv
rtl/wf_err_lost.sv
rtl/wf_err_merge.sv
rtl/wf_fifo.sv
rtl/wf_hazard_cam.sv
rtl/wf_mem_path.sv
rtl/wf_mem_read.sv
rtl/wf_plru.sv
rtl/wf_ram_1p.sv
rtl/wf_ram_1r1w.sv
rtl/wf_ras.sv
rtl/wf_rcv_count.sv
rtl/wf_rcv_queue.sv
rtl/wf_req_fifo.sv
rtl/wf_req_ingress.sv
rtl/wf_rr_arb.sv
rtl/wf_rst_sync.sv
rtl/wf_scrubber.sv
rtl/wf_secded_dec.sv
rtl/wf_secded_enc.sv
rtl/wf_sf_bank.sv
rtl/wf_sf_bypass.sv
rtl/wf_sf_decide.sv
rtl/wf_sf_decode.sv
rtl/wf_sf_encode.sv
rtl/wf_sf_pipeline.sv
rtl/wf_sharer_codec.sv
rtl/wf_snp_issue.sv
rtl/wf_snp_query.sv
rtl/wf_snp_rsp_check.sv
rtl/wf_snp_timeout.sv
rtl/wf_snoop_unit.sv
rtl/wf_trk_pools.sv
rtl/wf_trk_timeout.sv
rtl/wf_trk_epochs.sv
rtl/wf_trk_release.sv
rtl/wf_trk_read.sv
rtl/wf_trk_wb_rsv.sv
rtl/wf_tracker_table.sv
rtl/wf_trk_cpl.sv
rtl/wf_trk_progress.sv
rtl/wf_trk_entry.sv
rtl/wf_trk_replay.sv
rtl/wf_wait_queue.sv
rtl/wf_wb_buffer.sv
rtl/wf_wb_write.sv
rtl/wf_home_node.sv
