// Verdict and action stage

module dmp_verdict
  import dmp_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             rmw_verdict_result_valid_s9,
    input  dmp_frame_result_t                                rmw_verdict_result_s9,
    input  dmp_action_e       [NUM_REASONS-1:0]              regs_verdict_action,
    input  logic                                             regs_units_count_clear,
    output logic              [  NUM_PORTS-1:0]              verdict_valid,
    output logic              [  NUM_PORTS-1:0][        1:0] verdict_action,
    output logic              [  NUM_PORTS-1:0][        4:0] verdict_reason,
    output logic              [  NUM_PORTS-1:0]              verdict_hit,
    output logic              [  NUM_PORTS-1:0][  SUB_W-1:0] verdict_sub_id,
    output logic              [  NUM_PORTS-1:0][  TOD_W-1:0] verdict_timestamp,
    output logic              [NUM_REASONS-1:0][COUNT_W-1:0] verdict_regs_reason_count,
    output logic              [  NUM_PORTS-1:0][COUNT_W-1:0] verdict_regs_port_count
);

  assign verdict_valid             = '0;
  assign verdict_action            = '0;
  assign verdict_reason            = '0;
  assign verdict_hit               = '0;
  assign verdict_sub_id            = '0;
  assign verdict_timestamp         = '0;
  assign verdict_regs_reason_count = '0;
  assign verdict_regs_port_count   = '0;

endmodule
