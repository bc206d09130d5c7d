+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_rate_match_in.sv
rtl/dgn_rate_match_out.sv
dv/unit/dpath/tb_rate_match.sv
