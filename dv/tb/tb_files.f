+incdir+dv/tb
dv/tb/tb_dpi_pkg.sv
dv/tb/tb_buffer_mem.sv
dv/tb/tb_flash_ctrl.sv
dv/tb/tb_top.sv
