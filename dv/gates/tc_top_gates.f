// Transparent-clock top-level bench on the synthesized netlist
--top-module tb_tc_top
--timescale 1ps/1ps
build/gates/dmp_tc_top/netlist_cells.v
dv/gates/dmp_sram_models.v
rtl/tc/dmp_tc_pkg.sv
+incdir+dv/tc/tb
+incdir+dv/tc/tests
dv/tc/model/dmp_tc_model_pkg.sv
dv/tc/tb/dmp_tc_tb_if.sv
dv/tc/tb/dmp_tc_tb_pkg.sv
dv/tc/tests/dmp_tc_top_tests_pkg.sv
dv/tc/tb/dmp_tc_coverage.sv
dv/tc/tb/tb_tc_top.sv
dv/tc/tb/dmp_tc_getenv.cpp
