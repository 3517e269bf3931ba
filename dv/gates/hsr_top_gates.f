// HSR/PRP top-level bench on the synthesized netlist
--top-module tb_hsr_top
--timescale 1ps/1ps
build/gates/dmp_hsr_top/netlist_cells.v
dv/gates/dmp_sram_models.v
rtl/hsr/dmp_hsr_pkg.sv
+incdir+dv/hsr/tb
+incdir+dv/hsr/tb/publishers
+incdir+dv/hsr/tests
dv/hsr/model/dmp_hsr_model_pkg.sv
dv/hsr/tb/publishers/dmp_hsr_publishers_pkg.sv
dv/hsr/tb/dmp_hsr_tb_if.sv
dv/hsr/tb/dmp_hsr_tb_pkg.sv
dv/hsr/tests/dmp_hsr_top_tests_pkg.sv
dv/hsr/tb/tb_hsr_top.sv
