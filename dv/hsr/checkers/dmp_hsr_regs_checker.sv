// HSR register block checker

module dmp_hsr_regs_checker
  import dmp_hsr_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic            [APB_ADDR_W-1:0] paddr,
    input logic            [APB_DATA_W-1:0] pwdata,
    input logic            [           3:0] pstrb,
    input logic            [APB_DATA_W-1:0] prdata,
    input logic                             pready,
    input logic                             pslverr,
    input logic                             irq,
    input logic                             table_units_ready,
    input dmp_hsr_config_t                  regs_units_config,
    input logic                             regs_sched_read_valid,
    input logic            [  BUCKET_W-1:0] regs_sched_read_bucket,
    input logic                             sched_regs_read_taken,
    input logic                             table_regs_read_valid,
    input logic                             regs_table_flush_start,
    input logic                             regs_table_seq_write_valid,
    input logic                             regs_verdict_count_clear,
    input logic                             flush_busy,
    input logic                             read_busy_q,
    input logic            [   NUM_IRQ-1:0] irq_status_q,
    input logic            [   NUM_IRQ-1:0] irq_enable_q,
    input logic            [   NUM_IRQ-1:0] irq_set,
    input logic            [   NUM_IRQ-1:0] irq_clear
);

  localparam logic [3:0] PSTRB_FULL = 4'hF;
  localparam int unsigned TABLE_DATA_LAST = 32'(REG_TABLE_DATA) + NUM_WAYS * 16 - 4;
  localparam int unsigned COUNTERS_LAST = 32'(REG_COUNTERS) + (NUM_COUNTERS - 1) * 4;

  logic access;
  logic access_write;
  logic address_legal;
  logic address_read_only;
  logic locked_change;
  logic cmd_read;
  logic cmd_flush;
  logic cmd_refused;

  // Classify the address independently of the design decode
  always_comb begin
    address_legal = 1'b0;
    if (paddr[1:0] == 2'b00) begin
      address_legal = (paddr <= REG_COUNT_CLEAR)
          || ((paddr >= REG_TABLE_DATA) && (32'(paddr) <= TABLE_DATA_LAST))
          || ((paddr >= REG_COUNTERS) && (32'(paddr) <= COUNTERS_LAST));
    end
    address_read_only = (paddr == REG_ID) || (paddr == REG_STATUS)
        || ((paddr >= REG_TABLE_DATA) && (32'(paddr) <= TABLE_DATA_LAST))
        || ((paddr >= REG_COUNTERS) && (32'(paddr) <= COUNTERS_LAST));
  end

  assign access = psel && penable;
  assign access_write = pready && pwrite;
  assign locked_change = regs_units_config.enable
      && (pwdata[3:1] != {regs_units_config.fcs_present, regs_units_config.cut_through,
                          regs_units_config.mode});
  assign cmd_read = pwdata[16];
  assign cmd_flush = pwdata[17];
  assign cmd_refused = (cmd_read == cmd_flush)
      || (cmd_read && (!table_units_ready || read_busy_q || flush_busy))
      || (cmd_flush && (!table_units_ready || regs_units_config.enable || flush_busy || read_busy_q));

  // Master side of the protocol
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Completion with no wait state, and none in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(prdata));

  // PSLVERR rules
  a_bad_address :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !address_legal |-> pslverr);

  a_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pwrite && address_legal |-> !pslverr);

  a_partial_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (pstrb != PSTRB_FULL) |-> pslverr);

  a_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && address_read_only |-> pslverr);

  a_ctrl_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (paddr == REG_CTRL) && locked_change |-> pslverr);

  a_enable_during_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (paddr == REG_CTRL) && pwdata[0] && flush_busy |-> pslverr);

  a_ctrl_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (paddr == REG_CTRL) && (pstrb == PSTRB_FULL) && !locked_change
      && !(pwdata[0] && flush_busy) |-> !pslverr);

  a_forget_time_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (paddr == REG_FORGET_TIME) && (pwdata[APB_DATA_W-1:FORGET_W] != '0)
      |-> pslverr);

  a_seq_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (paddr == REG_SEQ_COUNTER) && regs_units_config.enable |-> pslverr);

  a_table_cmd_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && (paddr == REG_TABLE_CMD) && (pstrb == PSTRB_FULL)
      |-> pslverr == cmd_refused);

  // A refused access changes nothing
  a_error_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |=> $stable(
      regs_units_config
  ) && !regs_table_flush_start && !regs_table_seq_write_valid);

  a_error_no_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> !regs_verdict_count_clear);

  // Interlocks hold
  a_enable_excludes_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_units_config.enable && flush_busy));

  a_locked_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) regs_units_config.enable |=> $stable(
      regs_units_config.mode
  ) && $stable(
      regs_units_config.cut_through
  ) && $stable(
      regs_units_config.fcs_present
  ));

  // Host read handshake
  a_read_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_read_valid && !sched_regs_read_taken
      |=> regs_sched_read_valid && $stable(
      regs_sched_read_bucket
  ));

  a_read_valid_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_read_valid |-> read_busy_q);

  a_read_data_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_regs_read_valid |-> read_busy_q && !regs_sched_read_valid);

  // Pulses come only from a completing write
  a_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_verdict_count_clear |-> access_write && !pslverr && (paddr == REG_COUNT_CLEAR)
          && pwdata[0]);

  a_flush_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_table_flush_start |-> $past(
      access_write && !pslverr && (paddr == REG_TABLE_CMD) && cmd_flush
  ));

  a_seq_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_table_seq_write_valid |-> $past(
      access_write && !pslverr && (paddr == REG_SEQ_COUNTER)
  ));

  // Level interrupt from the enabled status
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(irq_status_q & irq_enable_q)
  ));

  // Cover points of the APB accesses, one per reason for pslverr
  typedef enum int {
    ERROR_UNLISTED,
    ERROR_MISALIGNED,
    ERROR_READ_ONLY,
    ERROR_PARTIAL_STROBE,
    ERROR_CTRL_LOCKED,
    ERROR_ENABLE_IN_FLUSH,
    ERROR_FORGET_TIME_RANGE,
    ERROR_SEQ_LOCKED,
    ERROR_CMD_NONE,
    ERROR_CMD_BOTH,
    ERROR_READ_NOT_READY,
    ERROR_READ_IN_READ,
    ERROR_READ_IN_FLUSH,
    ERROR_FLUSH_NOT_READY,
    ERROR_FLUSH_ENABLED,
    ERROR_FLUSH_IN_FLUSH,
    ERROR_FLUSH_IN_READ,
    NUM_ERRORS
  } error_e;

  logic [NUM_ERRORS-1:0] error_cause;
  logic                  rst_last_q;
  logic                  table_cmd_write;

  assign table_cmd_write = access_write && (paddr == REG_TABLE_CMD);

  // Classify every reason that applies, from the specification's rules
  always_comb begin
    error_cause = '0;
    error_cause[ERROR_UNLISTED] = paddr[1:0] == 2'b00 && !address_legal;
    error_cause[ERROR_MISALIGNED] = paddr[1:0] != 2'b00;
    error_cause[ERROR_READ_ONLY] = access_write && address_legal && address_read_only;
    error_cause[ERROR_PARTIAL_STROBE] = access_write && address_legal && pstrb != PSTRB_FULL;
    error_cause[ERROR_CTRL_LOCKED] = access_write && paddr == REG_CTRL && locked_change;
    error_cause[ERROR_ENABLE_IN_FLUSH] = access_write && paddr == REG_CTRL && pwdata[0]
        && flush_busy;
    error_cause[ERROR_FORGET_TIME_RANGE] = access_write && paddr == REG_FORGET_TIME
        && pwdata[APB_DATA_W-1:FORGET_W] != '0;
    error_cause[ERROR_SEQ_LOCKED] = access_write && paddr == REG_SEQ_COUNTER
        && regs_units_config.enable;
    error_cause[ERROR_CMD_NONE] = table_cmd_write && !cmd_read && !cmd_flush;
    error_cause[ERROR_CMD_BOTH] = table_cmd_write && cmd_read && cmd_flush;
    error_cause[ERROR_READ_NOT_READY] = table_cmd_write && cmd_read && !cmd_flush
        && !table_units_ready;
    error_cause[ERROR_READ_IN_READ] = table_cmd_write && cmd_read && !cmd_flush && read_busy_q;
    error_cause[ERROR_READ_IN_FLUSH] = table_cmd_write && cmd_read && !cmd_flush && flush_busy;
    error_cause[ERROR_FLUSH_NOT_READY] = table_cmd_write && cmd_flush && !cmd_read
        && !table_units_ready;
    error_cause[ERROR_FLUSH_ENABLED] = table_cmd_write && cmd_flush && !cmd_read
        && regs_units_config.enable;
    error_cause[ERROR_FLUSH_IN_FLUSH] = table_cmd_write && cmd_flush && !cmd_read && flush_busy;
    error_cause[ERROR_FLUSH_IN_READ] = table_cmd_write && cmd_flush && !cmd_read && read_busy_q;
  end

  always_ff @(posedge clk) begin
    rst_last_q <= rst_n;
  end

  covergroup hsr_apb_cg @(posedge clk);
    option.per_instance = 1;
    access_cp: coverpoint {
      pwrite, pslverr
    } iff (rst_n && pready) {
      bins read = {2'b00};
      bins read_error = {2'b01};
      bins write = {2'b10};
      bins write_error = {2'b11};
    }
    unlisted_cp: coverpoint error_cause[ERROR_UNLISTED] iff (pslverr) {bins refused = {1'b1};}
    misaligned_cp: coverpoint error_cause[ERROR_MISALIGNED] iff (pslverr) {bins refused = {1'b1};}
    read_only_cp: coverpoint error_cause[ERROR_READ_ONLY] iff (pslverr) {bins refused = {1'b1};}
    partial_strobe_cp: coverpoint error_cause[ERROR_PARTIAL_STROBE] iff (pslverr) {
      bins refused = {1'b1};
    }
    ctrl_locked_cp: coverpoint error_cause[ERROR_CTRL_LOCKED] iff (pslverr) {bins refused = {1'b1};}
    enable_in_flush_cp: coverpoint error_cause[ERROR_ENABLE_IN_FLUSH] iff (pslverr) {
      bins refused = {1'b1};
    }
    forget_time_range_cp: coverpoint error_cause[ERROR_FORGET_TIME_RANGE] iff (pslverr) {
      bins refused = {1'b1};
    }
    seq_locked_cp: coverpoint error_cause[ERROR_SEQ_LOCKED] iff (pslverr) {bins refused = {1'b1};}
    cmd_none_cp: coverpoint error_cause[ERROR_CMD_NONE] iff (pslverr) {bins refused = {1'b1};}
    cmd_both_cp: coverpoint error_cause[ERROR_CMD_BOTH] iff (pslverr) {bins refused = {1'b1};}
    read_not_ready_cp: coverpoint error_cause[ERROR_READ_NOT_READY] iff (pslverr) {
      bins refused = {1'b1};
    }
    read_in_read_cp: coverpoint error_cause[ERROR_READ_IN_READ] iff (pslverr) {
      bins refused = {1'b1};
    }
    read_in_flush_cp: coverpoint error_cause[ERROR_READ_IN_FLUSH] iff (pslverr) {
      bins refused = {1'b1};
    }
    flush_not_ready_cp: coverpoint error_cause[ERROR_FLUSH_NOT_READY] iff (pslverr) {
      bins refused = {1'b1};
    }
    flush_enabled_cp: coverpoint error_cause[ERROR_FLUSH_ENABLED] iff (pslverr) {
      bins refused = {1'b1};
    }
    flush_in_flush_cp: coverpoint error_cause[ERROR_FLUSH_IN_FLUSH] iff (pslverr) {
      bins refused = {1'b1};
    }
    flush_in_read_cp: coverpoint error_cause[ERROR_FLUSH_IN_READ] iff (pslverr) {
      bins refused = {1'b1};
    }
    first_cycle_cp: coverpoint pready && !rst_last_q iff (rst_n) {bins access = {1'b1};}
    command_cp: coverpoint {
      regs_table_flush_start,
      table_regs_read_valid,
      regs_table_seq_write_valid,
      regs_verdict_count_clear
    } iff (rst_n) {
      bins flush = {4'b1000};
      bins read_data = {4'b0100};
      bins seq_write = {4'b0010};
      bins count_clear = {4'b0001};
    }
  endgroup

  covergroup hsr_irq_cg @(posedge clk);
    option.per_instance = 1;
    live_evict_cp: coverpoint irq_set[IRQ_LIVE_EVICT] iff (rst_n) {bins set = {1'b1};}
    overrun_cp: coverpoint irq_set[IRQ_OVERRUN] iff (rst_n) {bins set = {1'b1};}
    flush_done_cp: coverpoint irq_set[IRQ_FLUSH_DONE] iff (rst_n) {bins set = {1'b1};}
    read_done_cp: coverpoint irq_set[IRQ_READ_DONE] iff (rst_n) {bins set = {1'b1};}
    set_meets_clear_cp: coverpoint |(irq_set & irq_clear) iff (rst_n) {bins stays_set = {1'b1};}
    line_cp: coverpoint irq iff (rst_n) {bins low = {1'b0}; bins high = {1'b1};}
  endgroup

  hsr_apb_cg apb_coverage = new();
  hsr_irq_cg irq_coverage = new();

endmodule

bind dmp_hsr_regs dmp_hsr_regs_checker u_regs_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .psel                      (psel),
    .penable                   (penable),
    .pwrite                    (pwrite),
    .paddr                     (paddr),
    .pwdata                    (pwdata),
    .pstrb                     (pstrb),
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
    .regs_table_flush_start    (regs_table_flush_start),
    .regs_table_seq_write_valid(regs_table_seq_write_valid),
    .regs_verdict_count_clear  (regs_verdict_count_clear),
    .flush_busy                (flush_busy),
    .read_busy_q               (read_busy_q),
    .irq_status_q              (irq_status_q),
    .irq_enable_q              (irq_enable_q),
    .irq_set                   (irq_set),
    .irq_clear                 (irq_clear)
);
