dv/hsr/checkers/dmp_hsr_scheduler_checker.sv
dv/hsr/checkers/dmp_hsr_verdict_checker.sv
dv/hsr/checkers/dmp_hsr_regs_checker.sv
dv/hsr/checkers/dmp_hsr_dup_table_checker.sv
dv/hsr/checkers/dmp_hsr_parser_checker.sv
dv/hsr/checkers/dmp_hsr_reset_checker.sv
