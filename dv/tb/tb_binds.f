formal/dgn_job_engine_check.sv
formal/dgn_result_writer_check.sv
dv/tb/tb_job_engine_bind.sv
dv/tb/tb_result_writer_bind.sv
