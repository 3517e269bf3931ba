// Corner-case bench
--top-module tb_corner
--timescale 1ps/1ps
-f rtl/dmp.f
-f dv/checkers/checkers.f
+incdir+dv/tb
+incdir+dv/tb/ied
+incdir+dv/tb/pcap
+incdir+dv/tests/corner
dv/model/dmp_ref_model.sv
dv/tb/dmp_tb_if.sv
dv/tb/dmp_tb_pkg.sv
dv/tb/ied/dmp_ied_pkg.sv
dv/tb/pcap/dmp_pcap_pkg.sv
dv/tests/corner/dmp_corner_tests_pkg.sv
dv/tests/corner/tb_corner.sv
