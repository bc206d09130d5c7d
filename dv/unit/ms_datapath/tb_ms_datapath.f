+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_app_mem.sv
rtl/dgn_circ_shift.sv
rtl/dgn_ms_msg.sv
rtl/dgn_ms_cnu.sv
rtl/dgn_ms_pp.sv
rtl/dgn_ms_pass.sv
rtl/dgn_ms_datapath.sv
-f rtl/sim_macros.f
dv/unit/ms_datapath/tb_ms_datapath.sv
