rtl/pkg/szp_pkg.sv
rtl/if/szp_rec_if.sv
rtl/ingress/szp_framer.sv
rtl/sva/szp_framer_chk.sv
dv/unit/ingress/tb_szp_framer.sv
