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
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module dgn_circ_shift --blackboxed-module dgn_app_mem --blackboxed-module dgn_ram_1r1w --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --top dgn_ms_datapath_equiv_formal dgn_pkg.sv fakeregfile_128x64.sv fakeregfile_32x46.sv dgn_ram_1r1w.sv dgn_app_mem.sv dgn_circ_shift.sv dgn_ms_pp.sv dgn_ms_pass.sv dgn_ms_pass_mutant.sv dgn_ms_datapath_equiv_formal.sv
cutpoint -blackbox
prep -top dgn_ms_datapath_equiv_formal

[files]
rtl/dgn_pkg.sv
rtl/dgn_assert.svh
rtl/macros/sim/fakeregfile_128x64.sv
rtl/macros/sim/fakeregfile_32x46.sv
rtl/dgn_ram_1r1w.sv
rtl/dgn_app_mem.sv
rtl/dgn_circ_shift.sv
rtl/dgn_ms_pp.sv
rtl/dgn_ms_pass.sv
formal/dgn_ms_datapath_equiv_formal.sv
equiv: dgn_ms_pass_mutant.sv $M39_M41_MUTANTS/m41/dgn_ms_pass_mutant.sv
check: dgn_ms_pass_mutant.sv $M39_M41_MUTANTS/m41_check/dgn_ms_pass_mutant.sv
