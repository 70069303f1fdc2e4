-f rtl/szp_small.f
-f rtl/szp_sva.f
-f dv/tb/tb_files.f
