+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_fifo.sv
rtl/dgn_crc32.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_rate_match_out.sv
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
