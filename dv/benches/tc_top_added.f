// Transparent-clock top-level bench of the added tests
--top-module tb_tc_top_added
--timescale 1ps/1ps
-f rtl/tc/dmp_tc.f
-f dv/tc/checkers/checkers.f
+incdir+dv/tc/tb
+incdir+dv/tc/tests
dv/tc/model/dmp_tc_model_pkg.sv
dv/tc/tb/dmp_tc_tb_if.sv
dv/tc/tb/dmp_tc_tb_pkg.sv
dv/tc/tests/dmp_tc_top_tests_pkg.sv
dv/tc/tests/dmp_tc_top_added_tests_pkg.sv
dv/tc/tb/dmp_tc_coverage.sv
dv/tc/tests/tb_tc_top_added.sv
dv/tc/tb/dmp_tc_getenv.cpp
