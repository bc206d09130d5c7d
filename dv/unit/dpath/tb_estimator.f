+incdir+rtl
rtl/dgn_pkg.sv
rtl/dgn_estimator.sv
dv/unit/dpath/tb_estimator.sv
