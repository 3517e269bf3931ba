// Durant-MAP top level

module dmp_top
  import dmp_pkg::*;
#(
    parameter int unsigned SUBSCRIPTIONS = NUM_SUBS,
    parameter int unsigned BUCKETS = NUM_BUCKETS,
    parameter int unsigned STASH_ENTRIES = STASH_DEPTH,
    parameter int unsigned QUEUE_RECORDS = QUEUE_DEPTH,
    parameter int unsigned INIT_LENGTH = INIT_CYCLES
) (
    input logic clk,
    input logic rst_n,

    // Time of day
    input logic [TOD_W-1:0] tod_ns,

    // Receive taps
    input logic [NUM_PORTS-1:0]                 tap_tvalid,
    input logic [NUM_PORTS-1:0][TAP_DATA_W-1:0] tap_tdata,
    input logic [NUM_PORTS-1:0][TAP_KEEP_W-1:0] tap_tkeep,
    input logic [NUM_PORTS-1:0]                 tap_tlast,
    input logic [NUM_PORTS-1:0]                 tap_tuser,

    // Verdicts
    output logic [NUM_PORTS-1:0]               verdict_valid,
    output logic [NUM_PORTS-1:0][ACTION_W-1:0] verdict_action,
    output logic [NUM_PORTS-1:0][REASON_W-1:0] verdict_reason,
    output logic [NUM_PORTS-1:0]               verdict_hit,
    output logic [NUM_PORTS-1:0][   SUB_W-1:0] verdict_sub_id,
    output logic [NUM_PORTS-1:0][   TOD_W-1:0] verdict_timestamp,

    // Status
    output logic ready,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq
);

  // Reset and initialization
  logic                                                   core_rst_n;
  logic                                                   init_units_active;
  logic              [            SUB_W-1:0]              init_units_index;
  logic                                                   init_units_ready;

  // Parsers to scheduler
  logic              [        NUM_PORTS-1:0]              parser_sched_valid_p2;
  dmp_desc_t         [        NUM_PORTS-1:0]              parser_sched_desc_p2;
  logic              [        NUM_PORTS-1:0]              parser_regs_overrun;

  // Host commands
  logic                                                   regs_sched_cmd_valid;
  dmp_host_cmd_t                                          regs_sched_cmd;
  logic                                                   sched_regs_cmd_taken;
  logic                                                   rmw_regs_result_valid;
  dmp_host_result_t                                       rmw_regs_result;

  // Shared pipeline
  dmp_token_t                                             sched_table_token_s0;
  logic                                                   sched_table_init_active_s0;
  logic              [            SUB_W-1:0]              sched_table_init_index_s0;
  dmp_match_token_t                                       table_rmw_token_s3;
  logic                                                   rmw_verdict_result_valid_s9;
  dmp_frame_result_t                                      rmw_verdict_result_s9;

  // Supervision
  logic                                                   rmw_sup_lookup_valid_s4;
  logic              [            SUB_W-1:0]              rmw_sup_lookup_sub_id_s4;
  logic                                                   sup_rmw_flag_s6;
  logic                                                   rmw_sup_update_valid_s7;
  dmp_sup_update_t                                        rmw_sup_update_s7;

  // Event queue
  logic              [RECORDS_PER_CYCLE-1:0]              sup_queue_valid;
  dmp_record_t       [RECORDS_PER_CYCLE-1:0]              sup_queue_record;
  logic                                                   regs_queue_pop;
  logic                                                   queue_regs_head_valid;
  dmp_record_t                                            queue_regs_head;
  logic              [    QUEUE_LEVEL_W-1:0]              queue_regs_level;
  logic                                                   queue_regs_drop;
  logic              [          COUNT_W-1:0]              queue_regs_drop_count;

  // Actions and counters
  dmp_action_e       [      NUM_REASONS-1:0]              regs_verdict_action;
  logic                                                   regs_units_count_clear;
  logic              [      NUM_REASONS-1:0][COUNT_W-1:0] verdict_regs_reason_count;
  logic              [        NUM_PORTS-1:0][COUNT_W-1:0] verdict_regs_port_count;

  dmp_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(core_rst_n)
  );

  dmp_init_ctrl #(
      .INIT_LENGTH(INIT_LENGTH)
  ) u_init_ctrl (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .init_units_active(init_units_active),
      .init_units_index (init_units_index),
      .init_units_ready (init_units_ready)
  );

  assign ready = init_units_ready;

  // Per-port parsers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_parser
    dmp_frame_parser u_parser (
        .clk                  (clk),
        .rst_n                (core_rst_n),
        .init_parser_ready    (init_units_ready),
        .tod_ns               (tod_ns),
        .tap_tvalid           (tap_tvalid[port]),
        .tap_tdata            (tap_tdata[port]),
        .tap_tkeep            (tap_tkeep[port]),
        .tap_tlast            (tap_tlast[port]),
        .tap_tuser            (tap_tuser[port]),
        .parser_sched_valid_p2(parser_sched_valid_p2[port]),
        .parser_sched_desc_p2 (parser_sched_desc_p2[port]),
        .parser_regs_overrun  (parser_regs_overrun[port])
    );
  end

  dmp_slot_scheduler u_slot_scheduler (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .init_units_active         (init_units_active),
      .init_units_index          (init_units_index),
      .init_sched_ready          (init_units_ready),
      .parser_sched_valid_p2     (parser_sched_valid_p2),
      .parser_sched_desc_p2      (parser_sched_desc_p2),
      .regs_sched_cmd_valid      (regs_sched_cmd_valid),
      .regs_sched_cmd            (regs_sched_cmd),
      .sched_regs_cmd_taken      (sched_regs_cmd_taken),
      .sched_table_token_s0      (sched_table_token_s0),
      .sched_table_init_active_s0(sched_table_init_active_s0),
      .sched_table_init_index_s0 (sched_table_init_index_s0)
  );

  // The table clears its buckets from the registered pass, one cycle behind the other units,
  // so that none of its SRAM pins is reached from another unit through logic.
  dmp_match_table #(
      .BUCKETS      (BUCKETS),
      .STASH_ENTRIES(STASH_ENTRIES)
  ) u_match_table (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .init_units_active   (sched_table_init_active_s0),
      .init_units_index    (sched_table_init_index_s0),
      .sched_table_token_s0(sched_table_token_s0),
      .table_rmw_token_s3  (table_rmw_token_s3)
  );

  dmp_state_rmw #(
      .SUBSCRIPTIONS(SUBSCRIPTIONS)
  ) u_state_rmw (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .init_units_active          (init_units_active),
      .init_units_index           (init_units_index),
      .table_rmw_token_s3         (table_rmw_token_s3),
      .rmw_sup_lookup_valid_s4    (rmw_sup_lookup_valid_s4),
      .rmw_sup_lookup_sub_id_s4   (rmw_sup_lookup_sub_id_s4),
      .sup_rmw_flag_s6            (sup_rmw_flag_s6),
      .rmw_sup_update_valid_s7    (rmw_sup_update_valid_s7),
      .rmw_sup_update_s7          (rmw_sup_update_s7),
      .rmw_verdict_result_valid_s9(rmw_verdict_result_valid_s9),
      .rmw_verdict_result_s9      (rmw_verdict_result_s9),
      .rmw_regs_result_valid      (rmw_regs_result_valid),
      .rmw_regs_result            (rmw_regs_result)
  );

  dmp_supervision #(
      .SUBSCRIPTIONS(SUBSCRIPTIONS)
  ) u_supervision (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .init_units_active       (init_units_active),
      .init_units_index        (init_units_index),
      .init_sup_ready          (init_units_ready),
      .tod_ns                  (tod_ns),
      .rmw_sup_lookup_valid_s4 (rmw_sup_lookup_valid_s4),
      .rmw_sup_lookup_sub_id_s4(rmw_sup_lookup_sub_id_s4),
      .sup_rmw_flag_s6         (sup_rmw_flag_s6),
      .rmw_sup_update_valid_s7 (rmw_sup_update_valid_s7),
      .rmw_sup_update_s7       (rmw_sup_update_s7),
      .sup_queue_valid         (sup_queue_valid),
      .sup_queue_record        (sup_queue_record)
  );

  dmp_verdict u_verdict (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .rmw_verdict_result_valid_s9(rmw_verdict_result_valid_s9),
      .rmw_verdict_result_s9      (rmw_verdict_result_s9),
      .regs_verdict_action        (regs_verdict_action),
      .regs_units_count_clear     (regs_units_count_clear),
      .verdict_valid              (verdict_valid),
      .verdict_action             (verdict_action),
      .verdict_reason             (verdict_reason),
      .verdict_hit                (verdict_hit),
      .verdict_sub_id             (verdict_sub_id),
      .verdict_timestamp          (verdict_timestamp),
      .verdict_regs_reason_count  (verdict_regs_reason_count),
      .verdict_regs_port_count    (verdict_regs_port_count)
  );

  dmp_event_queue #(
      .QUEUE_RECORDS(QUEUE_RECORDS)
  ) u_event_queue (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .sup_queue_valid       (sup_queue_valid),
      .sup_queue_record      (sup_queue_record),
      .regs_queue_pop        (regs_queue_pop),
      .regs_units_count_clear(regs_units_count_clear),
      .queue_regs_head_valid (queue_regs_head_valid),
      .queue_regs_head       (queue_regs_head),
      .queue_regs_level      (queue_regs_level),
      .queue_regs_drop       (queue_regs_drop),
      .queue_regs_drop_count (queue_regs_drop_count)
  );

  dmp_regs u_regs (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .init_regs_ready          (init_units_ready),
      .tod_ns                   (tod_ns),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .pstrb                    (pstrb),
      .pprot                    (pprot),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .irq                      (irq),
      .regs_sched_cmd_valid     (regs_sched_cmd_valid),
      .regs_sched_cmd           (regs_sched_cmd),
      .sched_regs_cmd_taken     (sched_regs_cmd_taken),
      .rmw_regs_result_valid    (rmw_regs_result_valid),
      .rmw_regs_result          (rmw_regs_result),
      .parser_regs_overrun      (parser_regs_overrun),
      .regs_verdict_action      (regs_verdict_action),
      .regs_units_count_clear   (regs_units_count_clear),
      .verdict_regs_reason_count(verdict_regs_reason_count),
      .verdict_regs_port_count  (verdict_regs_port_count),
      .regs_queue_pop           (regs_queue_pop),
      .queue_regs_head_valid    (queue_regs_head_valid),
      .queue_regs_head          (queue_regs_head),
      .queue_regs_level         (queue_regs_level),
      .queue_regs_drop          (queue_regs_drop),
      .queue_regs_drop_count    (queue_regs_drop_count)
  );

endmodule
