+incdir+rtl
+incdir+dv/unit/dpath
rtl/dgn_pkg.sv
rtl/dgn_estimator.sv
dv/unit/dpath/tb_estimator.sv
