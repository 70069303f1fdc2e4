// RAM wrappers, ASAP7 macro view
-f syn/szp_ram_macros.f
-f syn/szp_ram_models.f
-f dv/unit/ram/ram_behavioural.f
