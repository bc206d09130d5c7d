[tasks]
equiv
strict
check

[options]
equiv: mode prove
equiv: depth 4
strict: mode bmc
strict: depth 4
check: mode bmc
check: depth 24

[engines]
smtbmc bitwuzla

[script]
equiv: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_ram_1r1w --top dgn_ms_view_equiv_formal dgn_pkg.sv dgn_ram_1r1w.sv dgn_ms_view.sv dgn_ms_view_mutant.sv dgn_ms_view_equiv_formal.sv
check: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_ram_1r1w --top dgn_ms_view_equiv_formal dgn_pkg.sv dgn_ram_1r1w.sv dgn_ms_view.sv dgn_ms_view_mutant.sv dgn_ms_view_equiv_formal.sv
strict: read_slang -D SYNTHESIS -D FORMAL -D EDGES_FROM_RESET --blackboxed-module dgn_ram_1r1w --top dgn_ms_view_equiv_formal dgn_pkg.sv dgn_ram_1r1w.sv dgn_ms_view.sv dgn_ms_view_mutant.sv dgn_ms_view_equiv_formal.sv
cutpoint -blackbox
prep -top dgn_ms_view_equiv_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_ms_view.sv
rtl/dgn_ram_1r1w.sv
formal/dgn_ms_view_equiv_formal.sv
equiv: dgn_ms_view_mutant.sv $M32_M33_MUTANTS/m33/dgn_ms_view_mutant.sv
strict: dgn_ms_view_mutant.sv $M32_M33_MUTANTS/m33/dgn_ms_view_mutant.sv
check: dgn_ms_view_mutant.sv $M32_M33_MUTANTS/m33_check/dgn_ms_view_mutant.sv
