// RAM wrappers, ASAP7 macro view
// Keep the thousands of tile models as modules rather than inlining them, to shorten the build
-fno-inline
-f syn/szp_ram_macros.f
-f syn/szp_ram_models.f
-f dv/unit/ram/ram_behavioural.f
