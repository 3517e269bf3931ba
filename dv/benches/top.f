// Top-level bench
--top-module tb_top
--timescale 1ps/1ps
-f rtl/dmp.f
-f dv/checkers/checkers.f
+incdir+dv/tb
+incdir+dv/tests
dv/model/dmp_ref_model.sv
dv/tb/dmp_tb_if.sv
dv/tb/dmp_tb_pkg.sv
dv/tests/dmp_top_tests_pkg.sv
dv/tb/tb_top.sv
