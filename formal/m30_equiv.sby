[tasks]
equiv
control
check

[options]
equiv: mode prove
equiv: depth 2
control: mode prove
control: depth 2
check: mode bmc
check: depth 12

[engines]
equiv: smtbmc bitwuzla
control: smtbmc bitwuzla
check: smtbmc bitwuzla

[script]
equiv: read_slang -D SYNTHESIS -D FORMAL -G CHECK_LANES=1 --blackboxed-module dgn_bf_syndrome --top dgn_bf_core_equiv_formal dgn_pkg.sv dgn_bf_lane.sv dgn_bf_syndrome.sv dgn_bf_core.sv dgn_bf_core_mutant.sv dgn_bf_core_equiv_formal.sv
check: read_slang -D SYNTHESIS -D FORMAL -G CHECK_LANES=1 --blackboxed-module dgn_bf_syndrome --top dgn_bf_core_equiv_formal dgn_pkg.sv dgn_bf_lane.sv dgn_bf_syndrome.sv dgn_bf_core.sv dgn_bf_core_mutant.sv dgn_bf_core_equiv_formal.sv
control: read_slang -D SYNTHESIS -D FORMAL -G CHECK_LANES=0 --blackboxed-module dgn_bf_syndrome --blackboxed-module dgn_bf_lane --top dgn_bf_core_equiv_formal dgn_pkg.sv dgn_bf_lane.sv dgn_bf_syndrome.sv dgn_bf_core.sv dgn_bf_core_mutant.sv dgn_bf_core_equiv_formal.sv
cutpoint -blackbox
prep -top dgn_bf_core_equiv_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_bf_lane.sv
rtl/dgn_bf_syndrome.sv
rtl/dgn_bf_core.sv
formal/dgn_bf_core_equiv_formal.sv
equiv: dgn_bf_core_mutant.sv $M30_MUTANTS/m30/dgn_bf_core_mutant.sv
control: dgn_bf_core_mutant.sv $M30_MUTANTS/m30/dgn_bf_core_mutant.sv
check: dgn_bf_core_mutant.sv $M30_MUTANTS/check/dgn_bf_core_mutant.sv
