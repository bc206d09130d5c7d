+incdir+rtl
+incdir+dv/unit/dpath
rtl/dgn_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_crc32.sv
rtl/dgn_rate_match_out.sv
rtl/dgn_estimator.sv
rtl/dgn_result_stats.sv
rtl/dgn_result_writer.sv
dv/unit/dpath/tb_result_writer.sv
formal/dgn_result_writer_check.sv
dv/tb/tb_result_writer_bind.sv
