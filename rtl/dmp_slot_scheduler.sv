// Slot scheduler

module dmp_slot_scheduler
  import dmp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          init_sched_ready,
    input  logic          [NUM_PORTS-1:0] parser_sched_valid_p2,
    input  dmp_desc_t     [NUM_PORTS-1:0] parser_sched_desc_p2,
    input  logic                          regs_sched_cmd_valid,
    input  dmp_host_cmd_t                 regs_sched_cmd,
    output logic                          sched_regs_cmd_taken,
    output dmp_token_t                    sched_table_token_s0
);

  assign sched_regs_cmd_taken = 1'b0;
  assign sched_table_token_s0 = '0;

endmodule
