// Timestamped event queue

module dmp_event_queue
  import dmp_pkg::*;
#(
    parameter int unsigned QUEUE_RECORDS = QUEUE_DEPTH
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [RECORDS_PER_CYCLE-1:0] sup_queue_valid,
    input  dmp_record_t [RECORDS_PER_CYCLE-1:0] sup_queue_record,
    input  logic                                regs_queue_pop,
    input  logic                                regs_units_count_clear,
    output logic                                queue_regs_head_valid,
    output dmp_record_t                         queue_regs_head,
    output logic        [    QUEUE_LEVEL_W-1:0] queue_regs_level,
    output logic                                queue_regs_drop,
    output logic        [          COUNT_W-1:0] queue_regs_drop_count
);

  assign queue_regs_head_valid = 1'b0;
  assign queue_regs_head       = '0;
  assign queue_regs_level      = '0;
  assign queue_regs_drop       = 1'b0;
  assign queue_regs_drop_count = '0;

endmodule
