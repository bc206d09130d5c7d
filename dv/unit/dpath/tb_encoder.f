+incdir+rtl
rtl/dgn_pkg.sv
dv/model/dgn_code_rom_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_crc32.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_rate_match_out.sv
rtl/dgn_enc_accum.sv
rtl/dgn_ct_prefetch.sv
rtl/dgn_encoder.sv
dv/unit/dpath/tb_encoder.sv
