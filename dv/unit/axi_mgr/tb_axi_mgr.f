+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_fifo.sv
rtl/dgn_burst_split.sv
rtl/dgn_axi_issue.sv
rtl/dgn_axi_rd.sv
rtl/dgn_axi_wr.sv
rtl/dgn_axi_mgr.sv
dv/unit/axi_mgr/tb_axi_pkg.sv
dv/unit/axi_mgr/tb_axi_mem.sv
dv/unit/axi_mgr/tb_axi_mgr.sv
