+incdir+rtl
rtl/dgn_pkg.sv
dv/model/dgn_code_rom_pkg.sv
rtl/dgn_regs.sv
rtl/dgn_ram_1r1w.sv
rtl/macros/sim/fakeregfile_32x46.sv
rtl/dgn_code_copy.sv
rtl/dgn_code_table.sv
dv/unit/regs_ct/tb_regs_ct.sv
