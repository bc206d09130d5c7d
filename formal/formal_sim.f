+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_burst_split.sv
rtl/dgn_job_table.sv
rtl/dgn_sq_fetch.sv
formal/dgn_burst_split_formal.sv
formal/dgn_fifo_formal.sv
formal/dgn_job_table_formal.sv
formal/dgn_sq_fetch_formal.sv
formal/formal_sim_tb.sv
