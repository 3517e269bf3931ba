// Supervision deadlines and sweeper

module dmp_supervision
  import dmp_pkg::*;
#(
    parameter int unsigned SUBSCRIPTIONS = NUM_SUBS
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    init_units_active,
    input  logic            [            SUB_W-1:0] init_units_index,
    input  logic                                    init_sup_ready,
    input  logic            [            TOD_W-1:0] tod_ns,
    input  logic                                    rmw_sup_lookup_valid_s4,
    input  logic            [            SUB_W-1:0] rmw_sup_lookup_sub_id_s4,
    output logic                                    sup_rmw_flag_s5,
    input  logic                                    rmw_sup_update_valid_s5,
    input  dmp_sup_update_t                         rmw_sup_update_s5,
    output logic            [RECORDS_PER_CYCLE-1:0] sup_queue_valid,
    output dmp_record_t     [RECORDS_PER_CYCLE-1:0] sup_queue_record
);

  assign sup_rmw_flag_s5  = 1'b0;
  assign sup_queue_valid  = '0;
  assign sup_queue_record = '0;

endmodule
