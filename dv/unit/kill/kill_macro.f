// Kill unit at the large build's handle count, ASAP7 macro view
-fno-inline
-f syn/szp_ram_macros.f
-f syn/szp_ram_models.f
-f dv/unit/kill/kill_large.f
