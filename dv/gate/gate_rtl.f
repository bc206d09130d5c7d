+incdir+rtl
rtl/dgn_pkg.sv
-f rtl/sim_macros.f
