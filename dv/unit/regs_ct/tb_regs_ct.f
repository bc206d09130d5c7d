+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_code_rom_pkg.sv
rtl/dgn_regs.sv
rtl/dgn_code_table.sv
dv/unit/regs_ct/tb_regs_ct.sv
