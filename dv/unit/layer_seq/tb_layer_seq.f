+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_ram_1r1w.sv
-f rtl/sim_macros.f
rtl/dgn_ms_view.sv
rtl/dgn_layer_seq.sv
dv/unit/layer_seq/tb_layer_seq.sv
