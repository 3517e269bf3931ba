// HSR/PRP engine top level

module dmp_hsr_top
  import dmp_hsr_pkg::*;
#(
    parameter int unsigned STAMP_UNIT = STAMP_UNIT_CYCLES
) (
    input logic clk,
    input logic rst_n,

    // Receive taps A, B and I
    input logic [NUM_TAPS-1:0]                 tap_tvalid,
    input logic [NUM_TAPS-1:0][TAP_DATA_W-1:0] tap_tdata,
    input logic [NUM_TAPS-1:0][TAP_KEEP_W-1:0] tap_tkeep,
    input logic [NUM_TAPS-1:0]                 tap_tlast,
    input logic [NUM_TAPS-1:0]                 tap_tuser,

    // Head verdicts of A and B
    output logic            [NUM_RING-1:0] verdict_head_valid,
    output logic            [NUM_RING-1:0] verdict_head_forward,
    output dmp_hsr_reason_e [NUM_RING-1:0] verdict_head_reason,

    // End verdicts of A, B and I
    output logic            [NUM_TAPS-1:0]             verdict_end_valid,
    output dmp_hsr_dest_t   [NUM_TAPS-1:0]             verdict_end_dest,
    output dmp_hsr_edit_e   [NUM_TAPS-1:0]             verdict_end_edit,
    output dmp_hsr_reason_e [NUM_TAPS-1:0]             verdict_end_reason,
    output logic            [NUM_TAPS-1:0][ SEQ_W-1:0] verdict_end_seq,
    output logic            [NUM_TAPS-1:0][LSDU_W-1:0] verdict_end_lsdu_size,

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

  // Reset
  logic                                               core_rst_n;

  // Configuration and status
  dmp_hsr_config_t                                    regs_units_config;
  logic                                               table_units_ready;
  logic               [    NUM_TAPS-1:0]              parser_units_overrun;

  // Parsers to scheduler
  logic               [    NUM_TAPS-1:0]              parser_sched_head_valid_p2;
  dmp_hsr_head_desc_t [    NUM_TAPS-1:0]              parser_sched_head_p2;
  logic               [    NUM_TAPS-1:0]              parser_sched_end_valid_p2;
  dmp_hsr_end_desc_t  [    NUM_TAPS-1:0]              parser_sched_end_p2;

  // Host table read through the maintenance slot
  logic                                               regs_sched_read_valid;
  logic               [    BUCKET_W-1:0]              regs_sched_read_bucket;
  logic                                               sched_regs_read_taken;
  logic                                               table_regs_read_valid;
  dmp_hsr_bucket_t                                    table_regs_read_data;

  // Flush and sequence counter
  logic                                               regs_table_flush_start;
  logic                                               table_regs_flush_busy;
  logic                                               regs_table_seq_write_valid;
  logic               [       SEQ_W-1:0]              regs_table_seq_write_value;
  logic               [       SEQ_W-1:0]              table_regs_seq_counter;

  // Pipeline
  dmp_hsr_token_t                                     sched_table_token_s0;
  dmp_hsr_result_t                                    table_verdict_result_s3;

  // Counters
  logic                                               regs_verdict_count_clear;
  logic               [NUM_COUNTERS-1:0][COUNT_W-1:0] verdict_regs_counters;
  logic                                               verdict_regs_live_evict;

  // Reset release
  dmp_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(core_rst_n)
  );

  // Parsers
  for (genvar port = 0; port < NUM_TAPS; port++) begin : g_parser
    dmp_hsr_parser #(
        .PORT_ID(port)
    ) u_parser (
        .clk                       (clk),
        .rst_n                     (core_rst_n),
        .table_units_ready         (table_units_ready),
        .regs_units_config         (regs_units_config),
        .tap_tvalid                (tap_tvalid[port]),
        .tap_tdata                 (tap_tdata[port]),
        .tap_tkeep                 (tap_tkeep[port]),
        .tap_tlast                 (tap_tlast[port]),
        .tap_tuser                 (tap_tuser[port]),
        .parser_sched_head_valid_p2(parser_sched_head_valid_p2[port]),
        .parser_sched_head_p2      (parser_sched_head_p2[port]),
        .parser_sched_end_valid_p2 (parser_sched_end_valid_p2[port]),
        .parser_sched_end_p2       (parser_sched_end_p2[port]),
        .parser_units_overrun      (parser_units_overrun[port])
    );
  end

  // Slot scheduler
  dmp_hsr_scheduler u_scheduler (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .table_units_ready         (table_units_ready),
      .parser_sched_head_valid_p2(parser_sched_head_valid_p2),
      .parser_sched_head_p2      (parser_sched_head_p2),
      .parser_sched_end_valid_p2 (parser_sched_end_valid_p2),
      .parser_sched_end_p2       (parser_sched_end_p2),
      .regs_sched_read_valid     (regs_sched_read_valid),
      .regs_sched_read_bucket    (regs_sched_read_bucket),
      .sched_regs_read_taken     (sched_regs_read_taken),
      .sched_table_token_s0      (sched_table_token_s0)
  );

  // Duplicate table
  dmp_hsr_dup_table #(
      .STAMP_UNIT(STAMP_UNIT)
  ) u_dup_table (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .regs_units_config         (regs_units_config),
      .sched_table_token_s0      (sched_table_token_s0),
      .regs_table_flush_start    (regs_table_flush_start),
      .table_regs_flush_busy     (table_regs_flush_busy),
      .regs_table_seq_write_valid(regs_table_seq_write_valid),
      .regs_table_seq_write_value(regs_table_seq_write_value),
      .table_regs_seq_counter    (table_regs_seq_counter),
      .table_regs_read_valid     (table_regs_read_valid),
      .table_regs_read_data      (table_regs_read_data),
      .table_units_ready         (table_units_ready),
      .table_verdict_result_s3   (table_verdict_result_s3)
  );

  // Verdicts and counters
  dmp_hsr_verdict u_verdict (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .table_verdict_result_s3 (table_verdict_result_s3),
      .parser_units_overrun    (parser_units_overrun),
      .regs_verdict_count_clear(regs_verdict_count_clear),
      .verdict_head_valid      (verdict_head_valid),
      .verdict_head_forward    (verdict_head_forward),
      .verdict_head_reason     (verdict_head_reason),
      .verdict_end_valid       (verdict_end_valid),
      .verdict_end_dest        (verdict_end_dest),
      .verdict_end_edit        (verdict_end_edit),
      .verdict_end_reason      (verdict_end_reason),
      .verdict_end_seq         (verdict_end_seq),
      .verdict_end_lsdu_size   (verdict_end_lsdu_size),
      .verdict_regs_counters   (verdict_regs_counters),
      .verdict_regs_live_evict (verdict_regs_live_evict)
  );

  // Registers and interrupt
  dmp_hsr_regs u_regs (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .table_units_ready         (table_units_ready),
      .regs_units_config         (regs_units_config),
      .regs_sched_read_valid     (regs_sched_read_valid),
      .regs_sched_read_bucket    (regs_sched_read_bucket),
      .sched_regs_read_taken     (sched_regs_read_taken),
      .table_regs_read_valid     (table_regs_read_valid),
      .table_regs_read_data      (table_regs_read_data),
      .regs_table_flush_start    (regs_table_flush_start),
      .table_regs_flush_busy     (table_regs_flush_busy),
      .regs_table_seq_write_valid(regs_table_seq_write_valid),
      .regs_table_seq_write_value(regs_table_seq_write_value),
      .table_regs_seq_counter    (table_regs_seq_counter),
      .regs_verdict_count_clear  (regs_verdict_count_clear),
      .verdict_regs_counters     (verdict_regs_counters),
      .verdict_regs_live_evict   (verdict_regs_live_evict),
      .parser_units_overrun      (parser_units_overrun)
  );

  assign ready = table_units_ready;

endmodule
