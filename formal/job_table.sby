[tasks]
own
cid
count

[options]
mode prove
own: depth 2
cid: depth 2
count: depth 3

[engines]
smtbmc bitwuzla

[script]
own: read_slang -D SYNTHESIS -D FORMAL -G CHECK_OWN=1 -G CHECK_COUNT=0 -G CHECK_CID=0 --top dgn_job_table_formal dgn_pkg.sv dgn_job_table.sv dgn_job_table_formal.sv
cid: read_slang -D SYNTHESIS -D FORMAL -G CHECK_OWN=0 -G CHECK_COUNT=0 -G CHECK_CID=1 --top dgn_job_table_formal dgn_pkg.sv dgn_job_table.sv dgn_job_table_formal.sv
count: read_slang -D SYNTHESIS -D FORMAL -G CHECK_OWN=0 -G CHECK_COUNT=1 -G CHECK_CID=0 --top dgn_job_table_formal dgn_pkg.sv dgn_job_table.sv dgn_job_table_formal.sv
prep -top dgn_job_table_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_job_table.sv
formal/dgn_job_table_formal.sv
