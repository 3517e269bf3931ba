// Subscription state read-modify-write

module dmp_state_rmw
  import dmp_pkg::*;
#(
    parameter int unsigned SUBSCRIPTIONS = NUM_SUBS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          init_units_active,
    input  logic              [SUB_W-1:0] init_units_index,
    input  dmp_match_token_t              table_rmw_token_s3,
    output logic                          rmw_sup_lookup_valid_s4,
    output logic              [SUB_W-1:0] rmw_sup_lookup_sub_id_s4,
    input  logic                          sup_rmw_flag_s5,
    output logic                          rmw_sup_update_valid_s5,
    output dmp_sup_update_t               rmw_sup_update_s5,
    output logic                          rmw_verdict_result_valid_s9,
    output dmp_frame_result_t             rmw_verdict_result_s9,
    output logic                          rmw_regs_result_valid,
    output dmp_host_result_t              rmw_regs_result
);

  assign rmw_sup_lookup_valid_s4     = 1'b0;
  assign rmw_sup_lookup_sub_id_s4    = '0;
  assign rmw_sup_update_valid_s5     = 1'b0;
  assign rmw_sup_update_s5           = '0;
  assign rmw_verdict_result_valid_s9 = 1'b0;
  assign rmw_verdict_result_s9       = '0;
  assign rmw_regs_result_valid       = 1'b0;
  assign rmw_regs_result             = '0;

endmodule
