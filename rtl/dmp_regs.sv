// APB registers, table access and interrupt

module dmp_regs
  import dmp_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              init_regs_ready,
    input  logic             [        TOD_W-1:0]              tod_ns,
    input  logic                                              psel,
    input  logic                                              penable,
    input  logic                                              pwrite,
    input  logic             [   APB_ADDR_W-1:0]              paddr,
    input  logic             [   APB_DATA_W-1:0]              pwdata,
    input  logic             [              3:0]              pstrb,
    input  logic             [              2:0]              pprot,
    output logic             [   APB_DATA_W-1:0]              prdata,
    output logic                                              pready,
    output logic                                              pslverr,
    output logic                                              irq,
    output logic                                              regs_sched_cmd_valid,
    output dmp_host_cmd_t                                     regs_sched_cmd,
    input  logic                                              sched_regs_cmd_taken,
    input  logic                                              rmw_regs_result_valid,
    input  dmp_host_result_t                                  rmw_regs_result,
    input  logic             [    NUM_PORTS-1:0]              parser_regs_overrun,
    output dmp_action_e      [  NUM_REASONS-1:0]              regs_verdict_action,
    output logic                                              regs_units_count_clear,
    input  logic             [  NUM_REASONS-1:0][COUNT_W-1:0] verdict_regs_reason_count,
    input  logic             [    NUM_PORTS-1:0][COUNT_W-1:0] verdict_regs_port_count,
    output logic                                              regs_queue_pop,
    input  logic                                              queue_regs_head_valid,
    input  dmp_record_t                                       queue_regs_head,
    input  logic             [QUEUE_LEVEL_W-1:0]              queue_regs_level,
    input  logic                                              queue_regs_drop,
    input  logic             [      COUNT_W-1:0]              queue_regs_drop_count
);

  assign prdata                 = '0;
  assign pready                 = 1'b0;
  assign pslverr                = 1'b0;
  assign irq                    = 1'b0;
  assign regs_sched_cmd_valid   = 1'b0;
  assign regs_sched_cmd         = '0;
  assign regs_verdict_action    = '{default: ACTION_FORWARD};
  assign regs_units_count_clear = 1'b0;
  assign regs_queue_pop         = 1'b0;

endmodule
