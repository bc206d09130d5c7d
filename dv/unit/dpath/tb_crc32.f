+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_crc32.sv
dv/unit/dpath/tb_crc32.sv
