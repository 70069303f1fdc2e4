+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tests
dv/model/szp_model_pkg.sv
dv/tb/szp_tb_stream_if.sv
dv/tb/szp_tb_axil_if.sv
dv/tb/szp_tb_misc_if.sv
dv/tb/szp_tb_pkg.sv
dv/tests/szp_test_pkg.sv
dv/tb/tb_gate.sv
dv/tb/szp_tb_audit_probe.sv
