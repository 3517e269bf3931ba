rtl/dmp_pkg.sv
rtl/ram/dmp_ram_1p.sv
rtl/ram/dmp_ram_2p.sv
rtl/dmp_reset_sync.sv
rtl/dmp_init_ctrl.sv
rtl/dmp_parser_walker.sv
rtl/dmp_frame_parser.sv
rtl/dmp_slot_scheduler.sv
rtl/dmp_table_hash.sv
rtl/dmp_match_table.sv
rtl/dmp_state_rmw.sv
rtl/dmp_supervision.sv
rtl/dmp_verdict.sv
rtl/dmp_event_queue.sv
rtl/dmp_regs_pkg.sv
rtl/dmp_regs_irq.sv
rtl/dmp_regs.sv
rtl/dmp_top.sv
