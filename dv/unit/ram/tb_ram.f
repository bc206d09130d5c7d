+incdir+rtl
rtl/dgn_ram_1r1w.sv
rtl/dgn_ram_1rw.sv
rtl/dgn_fifo.sv
-f rtl/sim_macros.f
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram_1rw_check.sv
dv/unit/ram/tb_fifo_check.sv
dv/unit/ram/tb_ram.sv
