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

  localparam int unsigned ADDRESS_W = $clog2(SUBSCRIPTIONS);
  localparam int unsigned SUM_W = DEADLINE_W + DEADLINE_SHIFT;
  localparam int unsigned FORWARD_DEPTH = 3;

  // Token fields carried from S3 to S5
  typedef struct packed {
    logic               host;
    dmp_cmd_e           opcode;
    logic               clear_state;
    logic               matched;
    dmp_reason_e        early_reason;
    logic [SUB_W-1:0]   sub_id;
    logic [PORT_W-1:0]  port;
    logic [SLOT_W-1:0]  slot_wait;
    logic [TOD_W-1:0]   timestamp;
    logic [COUNT_W-1:0] st_num;
    logic [COUNT_W-1:0] sq_num;
    logic [COUNT_W-1:0] conf_rev;
    logic               simulation;
    logic               nds_com;
    dmp_table_result_t  table_result;
  } rmw_token_t;

  // S3
  logic                                  token_valid_s3;
  rmw_token_t                            token_s3;
  logic              [    ADDRESS_W-1:0] state_address_s3;
  logic                                  config_write_s3;
  logic              [        SUM_W-1:0] deadline_sum_s3;

  // S4
  logic                                  token_valid_s4;
  rmw_token_t                            token_s4;
  logic              [    ADDRESS_W-1:0] state_address_s4;
  logic              [        SUM_W-1:0] deadline_sum_s4;
  logic              [   DEADLINE_W-1:0] deadline_new_s4;
  logic              [   DEADLINE_W-1:0] late_base_s4;
  logic              [FORWARD_DEPTH-1:0] forward_match_s4;
  dmp_state_t                            state_ram_data_s4;
  dmp_config_t                           config_ram_data_s4;

  // S5
  logic                                  token_valid_s5;
  rmw_token_t                            token_s5;
  logic              [    ADDRESS_W-1:0] state_address_s5;
  logic              [   DEADLINE_W-1:0] deadline_new_s5;
  logic              [   DEADLINE_W-1:0] late_base_s5;
  logic              [FORWARD_DEPTH-1:0] forward_match_s5;
  dmp_state_t                            state_read_s5;
  dmp_config_t                           config_word_s5;
  dmp_state_t                            state_view_s5;
  logic                                  frame_valid_s5;
  logic                                  host_valid_s5;
  logic              [      COUNT_W-1:0] st_distance_s5;
  logic              [      COUNT_W-1:0] sq_distance_s5;
  logic              [   DEADLINE_W-1:0] late_margin_s5;
  logic                                  late_s5;
  logic                                  first_s5;
  dmp_reason_e                           class_reason_s5;
  logic                                  class_refresh_s5;
  logic                                  class_load_st_s5;
  dmp_reason_e                           reason_s5;
  logic                                  checks_pass_s5;
  logic                                  refresh_s5;
  logic                                  disarm_s5;
  logic                                  state_write_s5;
  dmp_state_t                            state_next_s5;
  logic                                  table_command_s5;
  dmp_frame_result_t                     frame_result_s5;

  // S6 to S9
  logic                                  frame_valid_s6;
  logic                                  frame_valid_s7;
  logic                                  frame_valid_s8;
  logic                                  frame_valid_s9;
  dmp_frame_result_t                     frame_result_s6;
  dmp_frame_result_t                     frame_result_s7;
  dmp_frame_result_t                     frame_result_s8;
  dmp_frame_result_t                     frame_result_s9;
  logic                                  state_write_s6;
  logic                                  state_write_s7;
  logic                                  state_write_s8;
  logic              [    ADDRESS_W-1:0] state_address_s6;
  logic              [    ADDRESS_W-1:0] state_address_s7;
  dmp_state_t                            state_next_s6;
  dmp_state_t                            state_next_s7;
  dmp_state_t                            state_next_s8;
  logic                                  host_valid_s6;
  dmp_cmd_e                              host_opcode_s6;
  dmp_table_result_t                     host_table_result_s6;
  dmp_config_t                           host_config_word_s6;
  logic                                  host_alarm_flag_s6;

  // State write port
  logic                                  state_ram_write;
  logic              [    ADDRESS_W-1:0] state_ram_write_address;
  dmp_state_t                            state_ram_write_data;

  logic                                  unused_inputs;

  // Collect the token at S3
  assign token_valid_s3 = table_rmw_token_s3.token.valid;

  always_comb begin
    token_s3.host = table_rmw_token_s3.token.host;
    token_s3.opcode = table_rmw_token_s3.token.cmd.opcode;
    token_s3.clear_state = table_rmw_token_s3.token.cmd.clear_state;
    token_s3.matched = !table_rmw_token_s3.token.host && table_rmw_token_s3.token.desc.goose_ok
        && table_rmw_token_s3.hit;
    token_s3.early_reason = table_rmw_token_s3.token.desc.goose_ok ? REASON_UNMATCHED
        : table_rmw_token_s3.token.desc.parse_reason;
    token_s3.sub_id = table_rmw_token_s3.token.host ? table_rmw_token_s3.token.cmd.sub_id
        : table_rmw_token_s3.sub_id;
    token_s3.port = table_rmw_token_s3.token.port;
    token_s3.slot_wait = table_rmw_token_s3.token.slot_wait;
    token_s3.timestamp = table_rmw_token_s3.token.desc.timestamp;
    token_s3.st_num = table_rmw_token_s3.token.desc.st_num;
    token_s3.sq_num = table_rmw_token_s3.token.desc.sq_num;
    token_s3.conf_rev = table_rmw_token_s3.token.desc.conf_rev;
    token_s3.simulation = table_rmw_token_s3.token.desc.simulation;
    token_s3.nds_com = table_rmw_token_s3.token.desc.nds_com;
    token_s3.table_result = table_rmw_token_s3.table_result;
  end

  assign state_address_s3 = token_s3.sub_id[ADDRESS_W-1:0];
  assign config_write_s3 = token_valid_s3 && token_s3.host && (token_s3.opcode == CMD_CONFIG_WRITE);

  // Add T and TAL, only bits 53:0 reach the deadline
  assign deadline_sum_s3 = token_s3.timestamp[SUM_W-1:0] + SUM_W'(table_rmw_token_s3.token.desc.tal_ns);

  // Config array, a host write takes the read slot of its own token
  dmp_ram_1p #(
      .DEPTH(SUBSCRIPTIONS),
      .WIDTH(CONFIG_W)
  ) u_config_ram (
      .clk           (clk),
      .mem_enable    (token_valid_s3),
      .mem_write     (config_write_s3),
      .mem_address   (state_address_s3),
      .mem_write_data(table_rmw_token_s3.token.cmd.config_word),
      .mem_write_mask({CONFIG_W{1'b1}}),
      .mem_read_data (config_ram_data_s4)
  );

  // State array, written from the S6 register or by the initialization pass
  assign state_ram_write = init_units_active || state_write_s6;
  assign state_ram_write_address = init_units_active ? init_units_index[ADDRESS_W-1:0]
      : state_address_s6;
  assign state_ram_write_data = init_units_active ? '0 : state_next_s6;

  dmp_ram_2p #(
      .DEPTH(SUBSCRIPTIONS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk          (clk),
      .write_enable (state_ram_write),
      .write_address(state_ram_write_address),
      .write_data   (state_ram_write_data),
      .write_mask   ({STATE_W{1'b1}}),
      .read_enable  (token_valid_s3),
      .read_address (state_address_s3),
      .read_data    (state_ram_data_s4)
  );

  // S3 to S4 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_s4 <= 1'b0;
    end else begin
      token_valid_s4 <= token_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_s3) begin
      token_s4        <= token_s3;
      deadline_sum_s4 <= deadline_sum_s3;
    end
  end

  assign state_address_s4 = token_s4.sub_id[ADDRESS_W-1:0];

  // Flag lookup for the frames that classify and for state reads
  assign rmw_sup_lookup_valid_s4 = token_valid_s4 && (token_s4.matched
      || (token_s4.host && token_s4.opcode == CMD_STATE_READ));
  assign rmw_sup_lookup_sub_id_s4 = token_s4.sub_id;

  // Round the deadline up to whole units
  assign deadline_new_s4 = deadline_sum_s4[SUM_W-1:DEADLINE_SHIFT]
      + DEADLINE_W'(|deadline_sum_s4[DEADLINE_SHIFT-1:0]);
  assign late_base_s4 = token_s4.timestamp[SUM_W-1:DEADLINE_SHIFT] - DEADLINE_W'(LATE_UNITS);

  // Compare with the tokens that will sit in S6, S7 and S8 next cycle
  assign forward_match_s4[0] = state_address_s4 == state_address_s5;
  assign forward_match_s4[1] = state_address_s4 == state_address_s6;
  assign forward_match_s4[2] = state_address_s4 == state_address_s7;

  // S4 to S5 registers, the macro outputs are registered before any logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_s5 <= 1'b0;
    end else begin
      token_valid_s5 <= token_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_s4) begin
      token_s5         <= token_s4;
      deadline_new_s5  <= deadline_new_s4;
      late_base_s5     <= late_base_s4;
      forward_match_s5 <= forward_match_s4;
      state_read_s5    <= state_ram_data_s4;
      config_word_s5   <= config_ram_data_s4;
    end
  end

  assign state_address_s5 = token_s5.sub_id[ADDRESS_W-1:0];
  assign frame_valid_s5 = token_valid_s5 && !token_s5.host;
  assign host_valid_s5 = token_valid_s5 && token_s5.host;

  // Take the newest write-back of the same entry. The S8 token wrote on the
  // edge that sampled this token's read, so its read data is corrupt then.
  always_comb begin
    if (forward_match_s5[0] && state_write_s6) begin
      state_view_s5 = state_next_s6;
    end else if (forward_match_s5[1] && state_write_s7) begin
      state_view_s5 = state_next_s7;
    end else if (forward_match_s5[2] && state_write_s8) begin
      state_view_s5 = state_next_s8;
    end else begin
      state_view_s5 = state_read_s5;
    end
  end

  // Counter distances and the late compare
  assign st_distance_s5 = dmp_seq_distance(token_s5.st_num, state_view_s5.st_num);
  assign sq_distance_s5 = dmp_seq_distance(token_s5.sq_num, state_view_s5.sq_num);
  assign late_margin_s5 = late_base_s5 - state_view_s5.deadline;
  assign late_s5 = state_view_s5.armed && !late_margin_s5[DEADLINE_W-1];
  assign first_s5 = !state_view_s5.state_valid || sup_rmw_flag_s5;

  // Classify, same means distance 0
  always_comb begin
    class_refresh_s5 = 1'b1;
    class_load_st_s5 = 1'b1;
    if (first_s5) begin
      class_reason_s5 = REASON_INITIAL;
    end else if (st_distance_s5 == COUNT_W'(1)) begin
      class_reason_s5 = REASON_NEW_EVENT;
    end else if (st_distance_s5 != '0 && !st_distance_s5[COUNT_W-1]) begin
      class_reason_s5 = REASON_MISSED;
    end else if (st_distance_s5 == '0 && sq_distance_s5 != '0 && !sq_distance_s5[COUNT_W-1]) begin
      class_reason_s5  = REASON_RETRANSMISSION;
      class_load_st_s5 = 1'b0;
    end else if (st_distance_s5 == '0 && sq_distance_s5 == '0) begin
      class_reason_s5  = REASON_DUPLICATE;
      class_refresh_s5 = 1'b0;
    end else begin
      class_reason_s5  = REASON_STALE;
      class_refresh_s5 = 1'b0;
    end
  end

  // Reason in priority order
  always_comb begin
    checks_pass_s5 = 1'b0;
    if (!token_s5.matched) begin
      reason_s5 = token_s5.early_reason;
    end else if (token_s5.simulation != config_word_s5.sim_mode) begin
      reason_s5 = REASON_SIMULATION;
    end else if (token_s5.conf_rev != config_word_s5.conf_rev) begin
      reason_s5 = REASON_CONFREV;
    end else if (token_s5.nds_com) begin
      reason_s5 = REASON_NDSCOM;
    end else begin
      reason_s5 = class_reason_s5;
      checks_pass_s5 = 1'b1;
    end
  end

  assign refresh_s5 = frame_valid_s5 && checks_pass_s5 && class_refresh_s5;
  assign disarm_s5 = host_valid_s5 && ((token_s5.opcode == CMD_STATE_RESET)
      || (token_s5.opcode == CMD_CONFIG_WRITE && token_s5.clear_state));
  assign state_write_s5 = refresh_s5 || disarm_s5;

  // Next state word, a state reset keeps the counters and the deadline
  always_comb begin
    state_next_s5 = state_view_s5;
    if (refresh_s5) begin
      if (class_load_st_s5) begin
        state_next_s5.st_num = token_s5.st_num;
      end
      state_next_s5.sq_num = token_s5.sq_num;
      state_next_s5.state_valid = 1'b1;
      state_next_s5.armed = 1'b1;
      state_next_s5.deadline = deadline_new_s5;
    end
    if (disarm_s5) begin
      state_next_s5.state_valid = 1'b0;
      state_next_s5.armed = 1'b0;
    end
  end

  // Supervision update of the token at S5
  assign rmw_sup_update_valid_s5 = state_write_s5;

  always_comb begin
    rmw_sup_update_s5.write_deadline = state_write_s5;
    rmw_sup_update_s5.deadline_word.sup_enable = refresh_s5 && config_word_s5.sup_enable;
    rmw_sup_update_s5.deadline_word.armed = refresh_s5;
    rmw_sup_update_s5.deadline_word.deadline = state_next_s5.deadline;
    rmw_sup_update_s5.flag_clear = disarm_s5 || (refresh_s5 && sup_rmw_flag_s5);
    rmw_sup_update_s5.record_alarm = refresh_s5 && config_word_s5.sup_enable && !sup_rmw_flag_s5
        && late_s5;
    rmw_sup_update_s5.record_clear = refresh_s5 && config_word_s5.sup_enable
        && (sup_rmw_flag_s5 || late_s5);
    rmw_sup_update_s5.sub_id = token_s5.sub_id;
  end

  // Frame result
  always_comb begin
    frame_result_s5.port = token_s5.port;
    frame_result_s5.slot_wait = token_s5.slot_wait;
    frame_result_s5.reason = reason_s5;
    frame_result_s5.hit = token_s5.matched;
    frame_result_s5.sub_id = token_s5.matched ? token_s5.sub_id : '0;
    frame_result_s5.timestamp = token_s5.timestamp;
  end

  assign table_command_s5 = token_s5.opcode inside {CMD_ENTRY_WRITE, CMD_ENTRY_READ,
      CMD_STASH_WRITE, CMD_STASH_READ, CMD_LOOKUP};

  // S5 to S6 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s6 <= 1'b0;
      host_valid_s6  <= 1'b0;
      state_write_s6 <= 1'b0;
    end else begin
      frame_valid_s6 <= frame_valid_s5;
      host_valid_s6  <= host_valid_s5;
      state_write_s6 <= state_write_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_s5) begin
      state_address_s6 <= state_address_s5;
      state_next_s6    <= state_next_s5;
    end
    if (frame_valid_s5) begin
      frame_result_s6 <= frame_result_s5;
    end
    if (host_valid_s5) begin
      host_opcode_s6       <= token_s5.opcode;
      host_table_result_s6 <= table_command_s5 ? token_s5.table_result : '0;
      host_config_word_s6  <= token_s5.opcode == CMD_CONFIG_READ ? config_word_s5 : '0;
      host_alarm_flag_s6   <= token_s5.opcode == CMD_STATE_READ && sup_rmw_flag_s5;
    end
  end

  // Host result, a state read shows the S5 view through the S6 register
  assign rmw_regs_result_valid = host_valid_s6;

  always_comb begin
    rmw_regs_result.opcode = host_opcode_s6;
    rmw_regs_result.table_result = host_table_result_s6;
    rmw_regs_result.config_word = host_config_word_s6;
    rmw_regs_result.state = host_opcode_s6 == CMD_STATE_READ ? state_next_s6 : '0;
    rmw_regs_result.alarm_flag = host_alarm_flag_s6;
  end

  // Write-backs held for forwarding and frame results on their way to S9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_write_s7 <= 1'b0;
      state_write_s8 <= 1'b0;
      frame_valid_s7 <= 1'b0;
      frame_valid_s8 <= 1'b0;
      frame_valid_s9 <= 1'b0;
    end else begin
      state_write_s7 <= state_write_s6;
      state_write_s8 <= state_write_s7;
      frame_valid_s7 <= frame_valid_s6;
      frame_valid_s8 <= frame_valid_s7;
      frame_valid_s9 <= frame_valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (state_write_s6) begin
      state_address_s7 <= state_address_s6;
      state_next_s7    <= state_next_s6;
    end
    if (state_write_s7) begin
      state_next_s8 <= state_next_s7;
    end
    if (frame_valid_s6) begin
      frame_result_s7 <= frame_result_s6;
    end
    if (frame_valid_s7) begin
      frame_result_s8 <= frame_result_s7;
    end
    if (frame_valid_s8) begin
      frame_result_s9 <= frame_result_s8;
    end
  end

  assign rmw_verdict_result_valid_s9 = frame_valid_s9;
  assign rmw_verdict_result_s9 = frame_result_s9;

  // Inputs the stage does not need
  assign unused_inputs = ^{
      table_rmw_token_s3.token.desc.key,
      table_rmw_token_s3.token.desc.hash0,
      table_rmw_token_s3.token.desc.hash1,
      table_rmw_token_s3.token.cmd.way,
      table_rmw_token_s3.token.cmd.bucket,
      table_rmw_token_s3.token.cmd.slot,
      table_rmw_token_s3.token.cmd.stash_index,
      table_rmw_token_s3.token.cmd.entry,
      init_units_index
  };

endmodule
