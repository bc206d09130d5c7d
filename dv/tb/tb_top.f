-f dv/tb/tb_rtl.f
-f dv/tb/tb_files.f
