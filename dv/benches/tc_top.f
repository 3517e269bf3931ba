// Transparent-clock top-level bench
--top-module tb_tc_top
--timescale 1ps/1ps
-f rtl/tc/dmp_tc.f
-f dv/tc/checkers/checkers.f
+incdir+dv/tc/tb
+incdir+dv/tc/tests
dv/tc/model/dmp_tc_model_pkg.sv
dv/tc/tb/dmp_tc_tb_if.sv
dv/tc/tb/dmp_tc_tb_pkg.sv
dv/tc/tests/dmp_tc_top_tests_pkg.sv
dv/tc/tb/dmp_tc_coverage.sv
dv/tc/tb/tb_tc_top.sv
dv/tc/tb/dmp_tc_getenv.cpp
