// Top-level bench on the synthesized netlist
--top-module tb_top
--timescale 1ps/1ps
build/gates/dmp_top/netlist_cells.v
dv/gates/dmp_sram_models.v
+incdir+dv/tb
+incdir+dv/tests
dv/model/dmp_ref_model.sv
dv/tb/dmp_tb_if.sv
dv/tb/dmp_tb_pkg.sv
dv/tests/dmp_top_tests_pkg.sv
dv/tb/tb_top.sv
