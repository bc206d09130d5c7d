[tasks]
equiv
check

[options]
equiv: mode prove
equiv: depth 2
check: mode bmc
check: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -Wno-index-oob --top dgn_ms_msg_equiv_formal dgn_pkg.sv dgn_ms_msg.sv dgn_ms_msg_mutant.sv dgn_ms_msg_equiv_formal.sv
setundef -anyseq
prep -top dgn_ms_msg_equiv_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/dgn_ms_msg.sv
formal/dgn_ms_msg_equiv_formal.sv
equiv: dgn_ms_msg_mutant.sv $M39_M41_MUTANTS/m39/dgn_ms_msg_mutant.sv
check: dgn_ms_msg_mutant.sv $M39_M41_MUTANTS/m39_check/dgn_ms_msg_mutant.sv
