// Corrector unit bench
--top-module dmp_tc_corrector_tb
-f rtl/tc/dmp_tc.f
-f dv/tc/checkers/checkers.f
+incdir+dv/tc/unit/corrector
dv/tc/model/dmp_tc_model_pkg.sv
dv/tc/unit/corrector/dmp_tc_corrector_tb_pkg.sv
dv/tc/unit/corrector/dmp_tc_corrector_tb.sv
