rtl/hsr/dmp_hsr_pkg.sv
rtl/ram/dmp_ram_1p.sv
rtl/dmp_reset_sync.sv
rtl/hsr/dmp_hsr_parser.sv
rtl/hsr/dmp_hsr_scheduler.sv
rtl/hsr/dmp_hsr_head_outcome.sv
rtl/hsr/dmp_hsr_table_control.sv
rtl/hsr/dmp_hsr_table_decide.sv
rtl/hsr/dmp_hsr_dup_table.sv
rtl/hsr/dmp_hsr_verdict_hold.sv
rtl/hsr/dmp_hsr_verdict.sv
rtl/hsr/dmp_hsr_regs.sv
rtl/hsr/dmp_hsr_top.sv
