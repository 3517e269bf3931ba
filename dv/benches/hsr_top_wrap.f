// HSR/PRP top-level bench at a stamp unit of 16 cycles, for host reads across a stamp wrap
--top-module tb_hsr_top
+define+DMP_HSR_STAMP_UNIT=16
--timescale 1ps/1ps
-f rtl/hsr/dmp_hsr.f
-f dv/hsr/checkers/checkers.f
+incdir+dv/hsr/tb
+incdir+dv/hsr/tb/publishers
+incdir+dv/hsr/tests
dv/hsr/model/dmp_hsr_model_pkg.sv
dv/hsr/tb/publishers/dmp_hsr_publishers_pkg.sv
dv/hsr/tb/dmp_hsr_tb_if.sv
dv/hsr/tb/dmp_hsr_tb_pkg.sv
dv/hsr/tests/dmp_hsr_top_tests_pkg.sv
dv/hsr/tb/tb_hsr_top.sv
