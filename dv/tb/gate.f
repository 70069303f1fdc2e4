-f rtl/szp_large.f
-f rtl/szp_sva.f
-f dv/tb/tb_files.f
