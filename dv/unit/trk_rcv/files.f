rtl/wf_rr_arb.sv
rtl/wf_ram_1r1w.sv
rtl/wf_req_fifo.sv
rtl/wf_hazard_cam.sv
rtl/wf_wait_queue.sv
rtl/wf_req_ingress.sv
rtl/wf_cw_table.sv
rtl/wf_trk_progress.sv
rtl/wf_trk_entry.sv
rtl/wf_trk_cpl.sv
rtl/wf_trk_replay.sv
rtl/wf_trk_pools.sv
rtl/wf_trk_timeout.sv
rtl/wf_trk_epochs.sv
rtl/wf_trk_release.sv
rtl/wf_trk_read.sv
rtl/wf_trk_wb_rsv.sv
rtl/wf_tracker_table.sv
dv/unit/trk_rcv/tb_trk_rcv.sv
