+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_ram_1r1w.sv
-f rtl/sim_macros.f
rtl/dgn_sq_fetch.sv
rtl/dgn_job_table.sv
rtl/dgn_job_dispatch.sv
rtl/dgn_cq_writer.sv
rtl/dgn_job_engine.sv
dv/unit/job_engine/tb_job_engine.sv
formal/dgn_job_engine_check.sv
dv/tb/tb_job_engine_bind.sv
