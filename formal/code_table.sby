[tasks]
slots
port

[options]
mode prove

[engines]
abc pdr

[script]
slots: read_slang -D SYNTHESIS -D FORMAL -G CHECK_SLOTS=1 -G CHECK_PORT=0 --blackboxed-module dgn_ram_1r1w --blackboxed-module dgn_code_copy --top dgn_code_table_formal dgn_pkg.sv fakeregfile_32x46.sv fakeregfile_128x64.sv dgn_ram_1r1w.sv dgn_code_copy.sv dgn_code_table.sv dgn_code_table_formal.sv
port: read_slang -D SYNTHESIS -D FORMAL -G CHECK_SLOTS=0 -G CHECK_PORT=1 --blackboxed-module dgn_ram_1r1w --blackboxed-module dgn_code_copy --top dgn_code_table_formal dgn_pkg.sv fakeregfile_32x46.sv fakeregfile_128x64.sv dgn_ram_1r1w.sv dgn_code_copy.sv dgn_code_table.sv dgn_code_table_formal.sv
cutpoint -blackbox
cutpoint dgn_code_table_formal/w:u_dut.written_q dgn_code_table_formal/w:u_dut.check_col_q
prep -top dgn_code_table_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/macros/sim/fakeregfile_32x46.sv
rtl/macros/sim/fakeregfile_128x64.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_code_copy.sv
rtl/dgn_code_table.sv
formal/dgn_code_table_formal.sv
