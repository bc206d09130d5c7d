+incdir+dv/tb
dv/tb/tb_dpi_pkg.sv
dv/tb/tb_buffer_mem.sv
dv/tb/tb_flash_ctrl.sv
dv/tb/tb_top.sv
formal/dgn_job_engine_check.sv
formal/dgn_result_writer_check.sv
dv/tb/tb_job_engine_bind.sv
dv/tb/tb_result_writer_bind.sv
