[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_crc32 --blackboxed-module dgn_rate_match_out --blackboxed-module dgn_estimator --top dgn_result_writer_formal dgn_pkg.sv dgn_fifo.sv dgn_crc32.sv dgn_rate_match_out.sv dgn_estimator.sv dgn_result_stats.sv dgn_result_writer.sv dgn_result_writer_check.sv dgn_result_writer_formal.sv
cutpoint -blackbox
prep -top dgn_result_writer_formal
memory_map
opt_clean

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_fifo.sv
rtl/dgn_crc32.sv
rtl/dgn_rate_match_out.sv
rtl/dgn_estimator.sv
rtl/dgn_result_stats.sv
rtl/dgn_result_writer.sv
formal/dgn_result_writer_check.sv
formal/dgn_result_writer_formal.sv
