// HSR/PRP corner-case bench
--top-module tb_hsr_corner
--timescale 1ps/1ps
-f rtl/hsr/dmp_hsr.f
-f dv/hsr/checkers/checkers.f
+incdir+dv/hsr/tb
+incdir+dv/hsr/tb/publishers
+incdir+dv/hsr/tb/pcap
+incdir+dv/hsr/tests
+incdir+dv/hsr/tests/corner
dv/hsr/model/dmp_hsr_model_pkg.sv
dv/hsr/tb/publishers/dmp_hsr_publishers_pkg.sv
dv/hsr/tb/pcap/dmp_hsr_pcap_pkg.sv
dv/hsr/tb/dmp_hsr_tb_if.sv
dv/hsr/tb/dmp_hsr_tb_pkg.sv
dv/hsr/tests/dmp_hsr_top_tests_pkg.sv
dv/hsr/tests/corner/dmp_hsr_corner_tests_pkg.sv
dv/hsr/tests/corner/tb_hsr_corner.sv
