-f dv/tb/tb_rtl.f
-f dv/tb/tb_files.f
-f dv/tb/tb_binds.f
