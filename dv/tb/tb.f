-f rtl/macros.f
-f rtl/bfec.f
dv/tb/bfec_tb_pkg.sv
dv/tb/bfec_tb_tests.sv
dv/tb/bfec_tb.sv
