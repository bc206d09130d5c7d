[tasks]
equiv
check

[options]
equiv: mode prove
equiv: depth 4
check: mode bmc
check: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_ram_1r1w --blackboxed-module dgn_code_copy --top dgn_code_table_equiv_formal dgn_pkg.sv fakeregfile_32x46.sv fakeregfile_128x64.sv dgn_ram_1r1w.sv dgn_code_copy.sv dgn_code_table.sv dgn_code_table_mutant.sv dgn_code_table_equiv_formal.sv
cutpoint -blackbox
prep -top dgn_code_table_equiv_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/macros/sim/fakeregfile_32x46.sv
rtl/macros/sim/fakeregfile_128x64.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_code_copy.sv
rtl/dgn_code_table.sv
formal/dgn_code_table_equiv_formal.sv
equiv: dgn_code_table_mutant.sv $M32_M33_MUTANTS/m32/dgn_code_table_mutant.sv
check: dgn_code_table_mutant.sv $M32_M33_MUTANTS/m32_check/dgn_code_table_mutant.sv
