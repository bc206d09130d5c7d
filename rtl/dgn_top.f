+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_ram_1rw.sv
rtl/dgn_fifo.sv
rtl/dgn_axi_issue.sv
rtl/dgn_axi_mgr.sv
rtl/dgn_axi_rd.sv
rtl/dgn_axi_wr.sv
rtl/dgn_bf_control.sv
rtl/dgn_bf_core.sv
rtl/dgn_bf_decoder.sv
rtl/dgn_bf_flip_plane.sv
rtl/dgn_bf_lane.sv
rtl/dgn_bf_loader.sv
rtl/dgn_bf_syndrome.sv
rtl/dgn_burst_split.sv
rtl/dgn_code_copy.sv
rtl/dgn_ct_prefetch.sv
rtl/dgn_code_table.sv
rtl/dgn_cq_writer.sv
rtl/dgn_crc32.sv
rtl/dgn_enc_accum.sv
rtl/dgn_encoder.sv
rtl/dgn_job_dispatch.sv
rtl/dgn_job_engine.sv
rtl/dgn_job_table.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_rate_match_out.sv
rtl/dgn_regs.sv
rtl/dgn_estimator.sv
rtl/dgn_result_stats.sv
rtl/dgn_result_writer.sv
rtl/dgn_sq_fetch.sv
rtl/dgn_app_mem.sv
rtl/dgn_circ_shift.sv
rtl/dgn_ms_msg.sv
rtl/dgn_ms_cnu.sv
rtl/dgn_ms_pp.sv
rtl/dgn_ms_pass.sv
rtl/dgn_ms_datapath.sv
rtl/dgn_ms_view.sv
rtl/dgn_layer_seq.sv
rtl/dgn_soft_combine.sv
rtl/dgn_ms_sources.sv
rtl/dgn_ms_intake.sv
rtl/dgn_ms_output.sv
rtl/dgn_ms_shell.sv
rtl/dgn_ms_decoder.sv
rtl/dgn_top.sv
