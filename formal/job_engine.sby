[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_sq_fetch --blackboxed-module dgn_cq_writer --blackboxed-module dgn_ram_1r1w --top dgn_job_engine_formal dgn_pkg.sv dgn_fifo.sv dgn_ram_1r1w.sv dgn_sq_fetch.sv dgn_job_table.sv dgn_job_dispatch.sv dgn_cq_writer.sv dgn_job_engine.sv dgn_job_engine_check.sv dgn_job_engine_formal.sv
cutpoint -blackbox
prep -top dgn_job_engine_formal
memory_map
opt_clean

[files]
dgn_pkg.sv $DGN_FORMAL_PKG4
rtl/dgn_assert.svh
rtl/dgn_fifo.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_sq_fetch.sv
rtl/dgn_job_table.sv
rtl/dgn_job_dispatch.sv
rtl/dgn_cq_writer.sv
rtl/dgn_job_engine.sv
formal/dgn_job_engine_check.sv
formal/dgn_job_engine_formal.sv
