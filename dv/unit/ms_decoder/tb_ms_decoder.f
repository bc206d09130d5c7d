-f rtl/dgn_ms.f
-f rtl/sim_macros.f
dv/model/dgn_code_rom_pkg.sv
rtl/dgn_code_copy.sv
rtl/dgn_code_table.sv
rtl/dgn_burst_split.sv
rtl/dgn_axi_issue.sv
rtl/dgn_axi_rd.sv
rtl/dgn_axi_wr.sv
rtl/dgn_axi_mgr.sv
dv/unit/axi_mgr/tb_axi_pkg.sv
dv/unit/axi_mgr/tb_axi_mem.sv
dv/unit/ms_decoder/tb_ms_decoder.sv
