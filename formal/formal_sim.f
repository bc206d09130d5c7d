+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_burst_split.sv
rtl/dgn_job_table.sv
rtl/dgn_sq_fetch.sv
rtl/dgn_crc32.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_rate_match_out.sv
rtl/dgn_soft_combine.sv
rtl/dgn_ms_sources.sv
rtl/dgn_ms_intake.sv
rtl/dgn_ms_output.sv
rtl/dgn_ms_shell.sv
rtl/dgn_ms_decoder.sv
formal/dgn_burst_split_formal.sv
formal/dgn_fifo_formal.sv
formal/dgn_job_table_formal.sv
formal/dgn_sq_fetch_formal.sv
formal/dgn_ms_decoder_formal.sv
formal/formal_sim_tb.sv
