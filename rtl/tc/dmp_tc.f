rtl/tc/dmp_tc_pkg.sv
rtl/ram/dmp_ram_2p.sv
rtl/dmp_reset_sync.sv
rtl/tc/dmp_tc_step_detect.sv
rtl/tc/dmp_tc_rx_stamp.sv
rtl/tc/dmp_tc_crc32.sv
rtl/tc/dmp_tc_walker.sv
rtl/tc/dmp_tc_fcs_check.sv
rtl/tc/dmp_tc_correction.sv
rtl/tc/dmp_tc_delay_line.sv
rtl/tc/dmp_tc_corrector.sv
rtl/tc/dmp_tc_capture_queue.sv
rtl/tc/dmp_tc_regs_counters.sv
rtl/tc/dmp_tc_regs.sv
rtl/tc/dmp_tc_top.sv
