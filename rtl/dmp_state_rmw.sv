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
    input  logic                          sup_rmw_flag_s6,
    output logic                          rmw_sup_update_valid_s7,
    output dmp_sup_update_t               rmw_sup_update_s7,
    output logic                          rmw_verdict_result_valid_s9,
    output dmp_frame_result_t             rmw_verdict_result_s9,
    output logic                          rmw_regs_result_valid,
    output dmp_host_result_t              rmw_regs_result
);

  localparam int unsigned ADDRESS_W = $clog2(SUBSCRIPTIONS);
  localparam int unsigned SUM_W = DEADLINE_W + DEADLINE_SHIFT;
  localparam int unsigned FORWARD_DEPTH = 3;

  // Token fields carried from S4 to S6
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

  // Initialization pass, registered at the unit edge
  logic                                  init_active_q;
  logic              [    ADDRESS_W-1:0] init_address_q;

  // S3
  logic                                  token_valid_s3;
  rmw_token_t                            token_s3;
  logic                                  lookup_s3;

  // S4
  logic                                  token_valid_s4;
  rmw_token_t                            token_s4;
  logic              [    ADDRESS_W-1:0] state_address_s4;
  logic                                  config_write_s4;
  dmp_config_t                           config_write_word_s4;
  logic              [     TAL_NS_W-1:0] tal_ns_s4;
  logic              [        SUM_W-1:0] deadline_sum_s4;

  // S5
  logic                                  token_valid_s5;
  rmw_token_t                            token_s5;
  logic              [    ADDRESS_W-1:0] state_address_s5;
  logic              [        SUM_W-1:0] deadline_sum_s5;
  logic              [   DEADLINE_W-1:0] deadline_new_s5;
  logic              [   DEADLINE_W-1:0] late_base_s5;
  logic              [FORWARD_DEPTH-1:0] forward_match_s5;
  dmp_state_t                            state_ram_data_s5;
  dmp_config_t                           config_ram_data_s5;

  // S6
  logic                                  token_valid_s6;
  rmw_token_t                            token_s6;
  logic              [    ADDRESS_W-1:0] state_address_s6;
  logic              [   DEADLINE_W-1:0] deadline_new_s6;
  logic              [   DEADLINE_W-1:0] late_base_s6;
  logic              [FORWARD_DEPTH-1:0] forward_match_s6;
  logic              [FORWARD_DEPTH-1:0] forward_hit_s6;
  dmp_state_t                            state_read_s6;
  dmp_config_t                           config_word_s6;
  dmp_state_t                            state_view_s6;
  logic                                  flag_view_s6;
  logic                                  frame_valid_s6;
  logic                                  host_valid_s6;
  logic              [      COUNT_W-1:0] st_distance_s6;
  logic              [      COUNT_W-1:0] sq_distance_s6;
  logic              [   DEADLINE_W-1:0] late_margin_s6;
  logic                                  late_s6;
  dmp_reason_e                           class_reason_s6;
  logic                                  class_refresh_s6;
  logic                                  class_load_st_s6;
  dmp_reason_e                           reason_s6;
  logic                                  checks_pass_s6;
  logic                                  refresh_s6;
  logic                                  disarm_s6;
  logic                                  state_write_s6;
  dmp_state_t                            state_next_s6;
  logic                                  table_command_s6;
  dmp_frame_result_t                     frame_result_s6;
  dmp_sup_update_t                       sup_update_s6;

  // S7 to S9
  logic                                  frame_valid_s7;
  logic                                  frame_valid_s8;
  logic                                  frame_valid_s9;
  dmp_frame_result_t                     frame_result_s7;
  dmp_frame_result_t                     frame_result_s8;
  dmp_frame_result_t                     frame_result_s9;
  logic                                  state_write_s7;
  logic                                  state_write_s8;
  logic                                  state_write_s9;
  logic              [    ADDRESS_W-1:0] state_address_s7;
  logic              [    ADDRESS_W-1:0] state_address_s8;
  dmp_state_t                            state_next_s7;
  dmp_state_t                            state_next_s8;
  dmp_state_t                            state_next_s9;
  dmp_sup_update_t                       update_s7;
  logic                                  host_valid_s7;
  dmp_host_result_t                      host_result_s7;

  // State write port
  logic                                  state_ram_write;
  logic              [    ADDRESS_W-1:0] state_ram_write_address;
  dmp_state_t                            state_ram_write_data;

  logic                                  unused_inputs;

  // Register the initialization pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q  <= 1'b0;
      init_address_q <= '0;
    end else begin
      init_active_q  <= init_units_active;
      init_address_q <= init_units_index[ADDRESS_W-1:0];
    end
  end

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

  // Flag lookup for the frames that classify and for state reads
  assign lookup_s3 = token_valid_s3 && (token_s3.matched
      || (token_s3.host && token_s3.opcode == CMD_STATE_READ));

  // S3 to S4 registers, the array addresses leave from here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_s4 <= 1'b0;
      config_write_s4 <= 1'b0;
      rmw_sup_lookup_valid_s4 <= 1'b0;
    end else begin
      token_valid_s4 <= token_valid_s3;
      config_write_s4 <= token_valid_s3 && token_s3.host && (token_s3.opcode == CMD_CONFIG_WRITE);
      rmw_sup_lookup_valid_s4 <= lookup_s3;
    end
  end

  // The lookup output has its own register, away from the hold buffers of the array address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_sup_lookup_sub_id_s4 <= '0;
    end else if (lookup_s3) begin
      rmw_sup_lookup_sub_id_s4 <= token_s3.sub_id;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_s3) begin
      token_s4             <= token_s3;
      config_write_word_s4 <= table_rmw_token_s3.token.cmd.config_word;
      tal_ns_s4            <= table_rmw_token_s3.token.desc.tal_ns;
    end
  end

  assign state_address_s4 = token_s4.sub_id[ADDRESS_W-1:0];

  // Add T and TAL, only bits 53:0 reach the deadline
  assign deadline_sum_s4  = token_s4.timestamp[SUM_W-1:0] + SUM_W'(tal_ns_s4);

  // Config array, a host write takes the read slot of its own token
  dmp_ram_1p #(
      .DEPTH(SUBSCRIPTIONS),
      .WIDTH(CONFIG_W)
  ) u_config_ram (
      .clk           (clk),
      .mem_enable    (token_valid_s4),
      .mem_write     (config_write_s4),
      .mem_address   (state_address_s4),
      .mem_write_data(config_write_word_s4),
      .mem_write_mask({CONFIG_W{1'b1}}),
      .mem_read_data (config_ram_data_s5)
  );

  // State array, written from the S7 register or by the initialization pass
  assign state_ram_write = init_active_q || state_write_s7;
  assign state_ram_write_address = init_active_q ? init_address_q : state_address_s7;
  assign state_ram_write_data = init_active_q ? '0 : state_next_s7;

  dmp_ram_2p #(
      .DEPTH(SUBSCRIPTIONS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk          (clk),
      .write_enable (state_ram_write),
      .write_address(state_ram_write_address),
      .write_data   (state_ram_write_data),
      .write_mask   ({STATE_W{1'b1}}),
      .read_enable  (token_valid_s4),
      .read_address (state_address_s4),
      .read_data    (state_ram_data_s5)
  );

  // S4 to S5 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_s5 <= 1'b0;
    end else begin
      token_valid_s5 <= token_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_s4) begin
      token_s5        <= token_s4;
      deadline_sum_s5 <= deadline_sum_s4;
    end
  end

  assign state_address_s5 = token_s5.sub_id[ADDRESS_W-1:0];

  // Round the deadline up to whole units
  assign deadline_new_s5 = deadline_sum_s5[SUM_W-1:DEADLINE_SHIFT]
      + DEADLINE_W'(|deadline_sum_s5[DEADLINE_SHIFT-1:0]);
  assign late_base_s5 = token_s5.timestamp[SUM_W-1:DEADLINE_SHIFT] - DEADLINE_W'(LATE_UNITS);

  // Compare with the tokens that will sit in S7, S8 and S9 next cycle
  assign forward_match_s5[0] = state_address_s5 == state_address_s6;
  assign forward_match_s5[1] = state_address_s5 == state_address_s7;
  assign forward_match_s5[2] = state_address_s5 == state_address_s8;

  // S5 to S6 registers, the macro outputs are registered before any logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_s6 <= 1'b0;
    end else begin
      token_valid_s6 <= token_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_s5) begin
      token_s6         <= token_s5;
      deadline_new_s6  <= deadline_new_s5;
      late_base_s6     <= late_base_s5;
      forward_match_s6 <= forward_match_s5;
      state_read_s6    <= state_ram_data_s5;
      config_word_s6   <= config_ram_data_s5;
    end
  end

  assign state_address_s6 = token_s6.sub_id[ADDRESS_W-1:0];
  assign frame_valid_s6 = token_valid_s6 && !token_s6.host;
  assign host_valid_s6 = token_valid_s6 && token_s6.host;

  // Take the newest write-back of the same entry. The S9 token wrote on the
  // edge that sampled this token's read, so its read data is corrupt then.
  assign forward_hit_s6[0] = forward_match_s6[0] && state_write_s7;
  assign forward_hit_s6[1] = forward_match_s6[1] && state_write_s8;
  assign forward_hit_s6[2] = forward_match_s6[2] && state_write_s9;

  always_comb begin
    if (forward_hit_s6[0]) begin
      state_view_s6 = state_next_s7;
    end else if (forward_hit_s6[1]) begin
      state_view_s6 = state_next_s8;
    end else if (forward_hit_s6[2]) begin
      state_view_s6 = state_next_s9;
    end else begin
      state_view_s6 = state_read_s6;
    end
  end

  // Ignore the supervision flag after a write by one of the three tokens ahead.
  // That write left the flag clear and cancels the sweeper decisions after it,
  // which the supervision unit learns too late. The flag is used last.
  assign flag_view_s6 = sup_rmw_flag_s6 && (forward_hit_s6 == '0);

  // Counter distances and the late compare
  assign st_distance_s6 = dmp_seq_distance(token_s6.st_num, state_view_s6.st_num);
  assign sq_distance_s6 = dmp_seq_distance(token_s6.sq_num, state_view_s6.sq_num);
  assign late_margin_s6 = late_base_s6 - state_view_s6.deadline;
  assign late_s6 = state_view_s6.armed && !late_margin_s6[DEADLINE_W-1];

  // Classify with the flag clear, same means distance 0
  always_comb begin
    class_refresh_s6 = 1'b1;
    class_load_st_s6 = 1'b1;
    if (!state_view_s6.state_valid) begin
      class_reason_s6 = REASON_INITIAL;
    end else if (st_distance_s6 == COUNT_W'(1)) begin
      class_reason_s6 = REASON_NEW_EVENT;
    end else if (st_distance_s6 != '0 && !st_distance_s6[COUNT_W-1]) begin
      class_reason_s6 = REASON_MISSED;
    end else if (st_distance_s6 == '0 && sq_distance_s6 != '0 && !sq_distance_s6[COUNT_W-1]) begin
      class_reason_s6  = REASON_RETRANSMISSION;
      class_load_st_s6 = 1'b0;
    end else if (st_distance_s6 == '0 && sq_distance_s6 == '0) begin
      class_reason_s6  = REASON_DUPLICATE;
      class_refresh_s6 = 1'b0;
    end else begin
      class_reason_s6  = REASON_STALE;
      class_refresh_s6 = 1'b0;
    end
  end

  // Reason in priority order, a set flag makes the class initial
  always_comb begin
    checks_pass_s6 = 1'b0;
    if (!token_s6.matched) begin
      reason_s6 = token_s6.early_reason;
    end else if (token_s6.simulation != config_word_s6.sim_mode) begin
      reason_s6 = REASON_SIMULATION;
    end else if (token_s6.conf_rev != config_word_s6.conf_rev) begin
      reason_s6 = REASON_CONFREV;
    end else if (token_s6.nds_com) begin
      reason_s6 = REASON_NDSCOM;
    end else begin
      reason_s6 = flag_view_s6 ? REASON_INITIAL : class_reason_s6;
      checks_pass_s6 = 1'b1;
    end
  end

  assign refresh_s6 = frame_valid_s6 && checks_pass_s6 && (class_refresh_s6 || flag_view_s6);
  assign disarm_s6 = host_valid_s6 && ((token_s6.opcode == CMD_STATE_RESET)
      || (token_s6.opcode == CMD_CONFIG_WRITE && token_s6.clear_state));
  assign state_write_s6 = refresh_s6 || disarm_s6;

  // Next state word, a state reset keeps the counters and the deadline
  always_comb begin
    state_next_s6 = state_view_s6;
    if (refresh_s6) begin
      if (class_load_st_s6 || flag_view_s6) begin
        state_next_s6.st_num = token_s6.st_num;
      end
      state_next_s6.sq_num = token_s6.sq_num;
      state_next_s6.state_valid = 1'b1;
      state_next_s6.armed = 1'b1;
      state_next_s6.deadline = deadline_new_s6;
    end
    if (disarm_s6) begin
      state_next_s6.state_valid = 1'b0;
      state_next_s6.armed = 1'b0;
    end
  end

  // Supervision update of the token
  always_comb begin
    sup_update_s6.write_deadline = state_write_s6;
    sup_update_s6.deadline_word.sup_enable = refresh_s6 && config_word_s6.sup_enable;
    sup_update_s6.deadline_word.armed = refresh_s6;
    sup_update_s6.deadline_word.deadline = state_next_s6.deadline;
    sup_update_s6.flag_clear = disarm_s6 || (refresh_s6 && flag_view_s6);
    sup_update_s6.record_alarm = refresh_s6 && config_word_s6.sup_enable && !flag_view_s6
        && late_s6;
    sup_update_s6.record_clear = refresh_s6 && config_word_s6.sup_enable
        && (flag_view_s6 || late_s6);
    sup_update_s6.sub_id = token_s6.sub_id;
  end

  // Frame result
  always_comb begin
    frame_result_s6.port = token_s6.port;
    frame_result_s6.slot_wait = token_s6.slot_wait;
    frame_result_s6.reason = reason_s6;
    frame_result_s6.hit = token_s6.matched;
    frame_result_s6.sub_id = token_s6.matched ? token_s6.sub_id : '0;
    frame_result_s6.timestamp = token_s6.timestamp;
  end

  assign table_command_s6 = token_s6.opcode inside {CMD_ENTRY_WRITE, CMD_ENTRY_READ,
      CMD_STASH_WRITE, CMD_STASH_READ, CMD_LOOKUP};

  // S6 to S7 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s7 <= 1'b0;
      host_valid_s7  <= 1'b0;
      state_write_s7 <= 1'b0;
    end else begin
      frame_valid_s7 <= frame_valid_s6;
      host_valid_s7  <= host_valid_s6;
      state_write_s7 <= state_write_s6;
    end
  end

  // Write-back and update registers load every cycle and count only with
  // their write bit. An enable here would load the late decision nets.
  always_ff @(posedge clk) begin
    state_address_s7 <= state_address_s6;
    state_next_s7    <= state_next_s6;
    update_s7        <= sup_update_s6;
  end

  always_ff @(posedge clk) begin
    if (frame_valid_s6) begin
      frame_result_s7 <= frame_result_s6;
    end
    if (host_valid_s6) begin
      host_result_s7.opcode       <= token_s6.opcode;
      host_result_s7.table_result <= table_command_s6 ? token_s6.table_result : '0;
      host_result_s7.config_word  <= token_s6.opcode == CMD_CONFIG_READ ? config_word_s6 : '0;
      host_result_s7.state        <= token_s6.opcode == CMD_STATE_READ ? state_next_s6 : '0;
      host_result_s7.alarm_flag   <= token_s6.opcode == CMD_STATE_READ && flag_view_s6;
    end
  end

  // Outputs leave from the S7 registers
  assign rmw_sup_update_valid_s7 = state_write_s7;
  assign rmw_sup_update_s7 = update_s7;
  assign rmw_regs_result_valid = host_valid_s7;
  assign rmw_regs_result = host_result_s7;

  // Write-backs held for forwarding and frame results on their way to S9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_write_s8 <= 1'b0;
      state_write_s9 <= 1'b0;
      frame_valid_s8 <= 1'b0;
      frame_valid_s9 <= 1'b0;
    end else begin
      state_write_s8 <= state_write_s7;
      state_write_s9 <= state_write_s8;
      frame_valid_s8 <= frame_valid_s7;
      frame_valid_s9 <= frame_valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    state_address_s8 <= state_address_s7;
    state_next_s8    <= state_next_s7;
    state_next_s9    <= state_next_s8;
  end

  always_ff @(posedge clk) begin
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
