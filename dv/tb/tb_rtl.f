-f rtl/dgn_top.f
-f rtl/sim_macros.f
