[tasks]
equiv
check
free

[options]
equiv: mode prove
equiv: depth 2
check: mode bmc
check: depth 16
free: mode bmc
free: depth 8

[engines]
smtbmc bitwuzla

[script]
~free: read_slang -D SYNTHESIS -D FORMAL --top dgn_estimator_equiv_formal dgn_pkg.sv dgn_estimator.sv dgn_estimator_mutant.sv dgn_estimator_equiv_formal.sv
free: read_slang -D SYNTHESIS -D FORMAL -D FREE_INDEX --top dgn_estimator_equiv_formal dgn_pkg.sv dgn_estimator.sv dgn_estimator_mutant.sv dgn_estimator_equiv_formal.sv
prep -top dgn_estimator_equiv_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_estimator.sv
formal/dgn_estimator_equiv_formal.sv
equiv: dgn_estimator_mutant.sv $M54_MUTANTS/m54/dgn_estimator_mutant.sv
free: dgn_estimator_mutant.sv $M54_MUTANTS/m54/dgn_estimator_mutant.sv
check: dgn_estimator_mutant.sv $M54_MUTANTS/m54_check/dgn_estimator_mutant.sv
