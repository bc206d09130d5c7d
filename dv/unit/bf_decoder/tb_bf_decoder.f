+incdir+rtl
rtl/dgn_pkg.sv
dv/model/dgn_code_rom_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_ct_prefetch.sv
rtl/dgn_code_copy.sv
rtl/dgn_code_table.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_ram_1r1w.sv
rtl/macros/sim/fakeregfile_128x64.sv
rtl/macros/sim/fakeregfile_32x46.sv
rtl/dgn_bf_lane.sv
rtl/dgn_bf_syndrome.sv
rtl/dgn_bf_flip_plane.sv
rtl/dgn_bf_core.sv
rtl/dgn_bf_loader.sv
rtl/dgn_bf_control.sv
rtl/dgn_bf_decoder.sv
dv/unit/bf_decoder/tb_bf_decoder.sv
