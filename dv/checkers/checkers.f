// Bound checkers of every unit
dv/checkers/dmp_frame_parser_checker.sv
dv/checkers/dmp_slot_scheduler_checker.sv
dv/checkers/dmp_match_table_checker.sv
dv/checkers/dmp_state_rmw_checker.sv
dv/checkers/dmp_supervision_checker.sv
dv/checkers/dmp_verdict_checker.sv
dv/checkers/dmp_event_queue_checker.sv
dv/checkers/dmp_regs_checker.sv
