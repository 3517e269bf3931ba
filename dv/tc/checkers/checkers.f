dv/tc/checkers/dmp_tc_corrector_port_checker.sv
dv/tc/checkers/dmp_tc_stamp_port_checker.sv
dv/tc/checkers/dmp_tc_capture_port_checker.sv
dv/tc/checkers/dmp_tc_regs_port_checker.sv
dv/tc/checkers/dmp_tc_reset_port_checker.sv
dv/tc/checkers/dmp_tc_corrector_checker.sv
dv/tc/checkers/dmp_tc_delay_line_checker.sv
dv/tc/checkers/dmp_tc_step_detect_checker.sv
dv/tc/checkers/dmp_tc_rx_stamp_checker.sv
dv/tc/checkers/dmp_tc_capture_queue_checker.sv
dv/tc/checkers/dmp_tc_regs_checker.sv
