// Duplicate table unit bench at a stamp unit of 8 cycles, for the stamp roll-over
--top-module dmp_hsr_table_tb
-GSTAMP_UNIT=8
// The tests are tasks of the bench module, which Verilator inlines into one
// large initial block, so that block is compiled without optimization
-CFLAGS -O0
+incdir+dv/hsr/unit/table
rtl/hsr/dmp_hsr_pkg.sv
rtl/ram/dmp_ram_1p.sv
rtl/hsr/dmp_hsr_head_outcome.sv
rtl/hsr/dmp_hsr_table_control.sv
rtl/hsr/dmp_hsr_table_decide.sv
rtl/hsr/dmp_hsr_dup_table.sv
dv/hsr/checkers/dmp_hsr_dup_table_checker.sv
dv/hsr/unit/table/dmp_hsr_table_reference_pkg.sv
dv/hsr/unit/table/dmp_hsr_table_tb.sv
