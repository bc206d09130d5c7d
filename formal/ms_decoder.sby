[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_layer_seq --blackboxed-module dgn_ms_datapath --blackboxed-module dgn_ms_pass --blackboxed-module dgn_ms_pp --blackboxed-module dgn_rate_match_in --blackboxed-module dgn_rate_match_out --blackboxed-module dgn_soft_combine --blackboxed-module dgn_fifo --blackboxed-module dgn_crc32 --blackboxed-module dgn_ms_view --blackboxed-module dgn_app_mem --blackboxed-module dgn_ms_cnu --blackboxed-module dgn_circ_shift --blackboxed-module dgn_ms_msg --blackboxed-module dgn_ram_1r1w --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --top dgn_ms_decoder_formal dgn_pkg.sv fakeregfile_128x64.sv fakeregfile_32x46.sv dgn_ram_1r1w.sv dgn_app_mem.sv dgn_ms_msg.sv dgn_ms_cnu.sv dgn_circ_shift.sv dgn_ms_view.sv dgn_fifo.sv dgn_crc32.sv dgn_rate_match_in.sv dgn_rate_match_out.sv dgn_layer_seq.sv dgn_ms_pp.sv dgn_ms_pass.sv dgn_ms_datapath.sv dgn_soft_combine.sv dgn_ms_sources.sv dgn_ms_intake.sv dgn_ms_output.sv dgn_ms_shell.sv dgn_ms_decoder.sv dgn_ms_decoder_formal.sv
cutpoint -blackbox
prep -top dgn_ms_decoder_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/macros/sim/fakeregfile_128x64.sv
rtl/macros/sim/fakeregfile_32x46.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_app_mem.sv
rtl/dgn_ms_msg.sv
rtl/dgn_ms_cnu.sv
rtl/dgn_circ_shift.sv
rtl/dgn_ms_view.sv
rtl/dgn_fifo.sv
rtl/dgn_crc32.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_rate_match_out.sv
rtl/dgn_layer_seq.sv
rtl/dgn_ms_pp.sv
rtl/dgn_ms_pass.sv
rtl/dgn_ms_datapath.sv
rtl/dgn_soft_combine.sv
rtl/dgn_ms_sources.sv
rtl/dgn_ms_intake.sv
rtl/dgn_ms_output.sv
rtl/dgn_ms_shell.sv
rtl/dgn_ms_decoder.sv
formal/dgn_ms_decoder_formal.sv
