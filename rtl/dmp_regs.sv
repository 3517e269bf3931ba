// APB registers, table access and interrupt

module dmp_regs
  import dmp_pkg::*;
  import dmp_regs_pkg::*;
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

  // Access decode and read capture
  dmp_reg_decode_t                                             setup_decode;
  dmp_reg_select_e                                             access_select_q;
  logic                      [   APB_DATA_W-1:0]               read_value;
  logic                      [   APB_DATA_W-1:0]               read_data_q;

  // Access checks and write strobes
  logic                                                        access_cmd_group;
  logic                      [   APB_DATA_W-1:0]               cmd_write_word;
  logic                                                        cmd_opcode_legal;
  logic                                                        access_error;
  logic                                                        access_write;
  logic                                                        write_enable;
  logic                                                        cmd_start;

  // Read-write registers
  logic                      [        INT_W-1:0]               int_enable_q;
  logic                      [QUEUE_LEVEL_W-1:0]               queue_threshold_q;
  logic                      [   APB_DATA_W-1:0]               queue_age_limit_q;
  logic                      [  NUM_REASONS-1:0][ACTION_W-1:0] action_q;
  dmp_cmd_word_t                                               cmd_q;
  dmp_location_word_t                                          cmd_location_q;
  logic                      [        SUB_W-1:0]               cmd_sub_id_q;
  logic                      [        MAC_W-1:0]               cmd_dst_mac_q;
  dmp_vid_appid_word_t                                         cmd_vid_appid_q;
  dmp_entry_word_t                                             cmd_entry_q;
  logic                      [      COUNT_W-1:0]               cmd_conf_rev_q;
  dmp_config_flags_word_t                                      cmd_config_flags_q;

  // Command progress and result
  logic                                                        cmd_busy_q;
  logic                                                        cmd_valid_q;
  dmp_result_regs_t                                            result_d;
  dmp_result_regs_t                                            result_q;

  // Counters and interrupt
  logic                      [    NUM_PORTS-1:0][ COUNT_W-1:0] overrun_count_q;
  logic                      [        INT_W-1:0]               int_set;
  logic                      [        INT_W-1:0]               int_clear;
  logic                      [        INT_W-1:0]               int_status;

  // Read fields
  dmp_result_location_word_t                                   result_location_word;
  dmp_hash_word_t                                              result_hash_word;
  dmp_entry_word_t                                             result_entry_word;
  dmp_vid_appid_word_t                                         result_vid_appid_word;
  dmp_config_flags_word_t                                      result_config_flags_word;
  dmp_state_flags_word_t                                       result_state_flags_word;
  dmp_head_info_word_t                                         head_info_word;
  logic                      [        TOD_W-1:0]               head_timestamp;

  logic                                                        unused_inputs;

  // Decode the address in the setup phase
  assign setup_decode = dmp_reg_decode(paddr);

  // Read data is captured while psel is high, so a read returns the values of the cycle before
  // its access phase. The capture also runs in reset, which makes the first access after reset
  // return reset values without a wait state.
  always_ff @(posedge clk) begin
    if (psel) begin
      access_select_q <= setup_decode.select;
      read_data_q     <= read_value;
    end
  end

  // Complete every access at once out of reset
  assign pready = psel && penable && rst_n;
  assign prdata = (pready && !pwrite) ? read_data_q : '0;

  // Check the access
  assign access_cmd_group = access_select_q inside {
      SEL_CMD,
      SEL_CMD_STATUS,
      SEL_CMD_LOCATION,
      SEL_CMD_SUB_ID,
      SEL_CMD_KEY_DA_LO,
      SEL_CMD_KEY_DA_HI,
      SEL_CMD_KEY_VID_APPID,
      SEL_CMD_ENTRY,
      SEL_CMD_CONFREV,
      SEL_CMD_CONFIG_FLAGS
  };
  assign cmd_write_word = dmp_strobe_merge(cmd_q, pwdata, pstrb) & CMD_MASK;
  assign cmd_opcode_legal = (cmd_write_word[3:0] >= 4'(CMD_ENTRY_WRITE))
      && (cmd_write_word[3:0] <= 4'(CMD_STATE_RESET));

  always_comb begin
    access_error = 1'b0;
    if (access_select_q == SEL_NONE) begin
      access_error = 1'b1;
    end else if (pwrite && access_cmd_group && (cmd_busy_q || !init_regs_ready)) begin
      access_error = 1'b1;
    end else if (pwrite && (access_select_q == SEL_CMD) && !cmd_opcode_legal) begin
      access_error = 1'b1;
    end
  end

  assign pslverr = pready && access_error;
  assign access_write = psel && penable && pwrite;
  assign write_enable = access_write && !access_error;
  assign cmd_start = write_enable && (access_select_q == SEL_CMD);

  // Control, interrupt and action registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q      <= '0;
      queue_threshold_q <= QUEUE_THRESHOLD_RESET;
      queue_age_limit_q <= QUEUE_AGE_LIMIT_RESET;
      action_q          <= {ACTION_1_W'(ACTION_1_RESET), ACTION_0_RESET};
    end else if (write_enable) begin
      unique case (access_select_q)
        SEL_INT_ENABLE: begin
          int_enable_q <=
              INT_W'(dmp_strobe_merge(APB_DATA_W'(int_enable_q), pwdata, pstrb) & INT_ENABLE_MASK);
        end
        SEL_QUEUE_THRESHOLD: begin
          queue_threshold_q <=
              QUEUE_LEVEL_W'(dmp_strobe_merge(APB_DATA_W'(queue_threshold_q), pwdata, pstrb) &
                             QUEUE_THRESHOLD_MASK);
        end
        SEL_QUEUE_AGE_LIMIT: begin
          queue_age_limit_q <= dmp_strobe_merge(queue_age_limit_q, pwdata, pstrb);
        end
        SEL_ACTION_0: begin
          action_q[ACTION_0_REASONS-1:0] <=
              dmp_strobe_merge(action_q[ACTION_0_REASONS-1:0], pwdata, pstrb);
        end
        SEL_ACTION_1: begin
          action_q[NUM_REASONS-1:ACTION_0_REASONS] <=
              ACTION_1_W'(dmp_strobe_merge(APB_DATA_W'(action_q[NUM_REASONS-1:ACTION_0_REASONS]),
                                           pwdata, pstrb) & ACTION_1_MASK);
        end
        default: ;
      endcase
    end
  end

  for (genvar reason = 0; reason < NUM_REASONS; reason++) begin : g_action
    assign regs_verdict_action[reason] = dmp_action_e'(action_q[reason]);
  end

  // Command staging registers, frozen while a command is busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q              <= '0;
      cmd_location_q     <= '0;
      cmd_sub_id_q       <= '0;
      cmd_dst_mac_q      <= '0;
      cmd_vid_appid_q    <= '0;
      cmd_entry_q        <= '0;
      cmd_conf_rev_q     <= '0;
      cmd_config_flags_q <= '0;
    end else if (write_enable) begin
      unique case (access_select_q)
        SEL_CMD: begin
          cmd_q <= dmp_cmd_word_t'(cmd_write_word);
        end
        SEL_CMD_LOCATION: begin
          cmd_location_q <= dmp_location_word_t
              '(dmp_strobe_merge(cmd_location_q, pwdata, pstrb) & CMD_LOCATION_MASK);
        end
        SEL_CMD_SUB_ID: begin
          cmd_sub_id_q <=
              SUB_W'(dmp_strobe_merge(APB_DATA_W'(cmd_sub_id_q), pwdata, pstrb) & CMD_SUB_ID_MASK);
        end
        SEL_CMD_KEY_DA_LO: begin
          cmd_dst_mac_q[31:0] <= dmp_strobe_merge(cmd_dst_mac_q[31:0], pwdata, pstrb);
        end
        SEL_CMD_KEY_DA_HI: begin
          cmd_dst_mac_q[MAC_W-1:32] <= 16'(dmp_strobe_merge(APB_DATA_W'(cmd_dst_mac_q[MAC_W-1:32]),
                                                            pwdata, pstrb) & CMD_KEY_DA_HI_MASK);
        end
        SEL_CMD_KEY_VID_APPID: begin
          cmd_vid_appid_q <= dmp_vid_appid_word_t
              '(dmp_strobe_merge(cmd_vid_appid_q, pwdata, pstrb) & CMD_KEY_VID_APPID_MASK);
        end
        SEL_CMD_ENTRY: begin
          cmd_entry_q <=
              dmp_entry_word_t'(dmp_strobe_merge(cmd_entry_q, pwdata, pstrb) & CMD_ENTRY_MASK);
        end
        SEL_CMD_CONFREV: begin
          cmd_conf_rev_q <= dmp_strobe_merge(cmd_conf_rev_q, pwdata, pstrb);
        end
        SEL_CMD_CONFIG_FLAGS: begin
          cmd_config_flags_q <= dmp_config_flags_word_t
              '(dmp_strobe_merge(cmd_config_flags_q, pwdata, pstrb) & CMD_CONFIG_FLAGS_MASK);
        end
        default: ;
      endcase
    end
  end

  // Assemble the command from the staging registers
  always_comb begin
    regs_sched_cmd                        = '0;
    regs_sched_cmd.opcode                 = dmp_cmd_e'(cmd_q.opcode);
    regs_sched_cmd.way                    = cmd_location_q.way;
    regs_sched_cmd.bucket                 = cmd_location_q.bucket;
    regs_sched_cmd.slot                   = cmd_location_q.slot;
    regs_sched_cmd.stash_index            = cmd_location_q.stash_index;
    regs_sched_cmd.entry.valid            = cmd_entry_q.valid;
    regs_sched_cmd.entry.key.dst_mac      = cmd_dst_mac_q;
    regs_sched_cmd.entry.key.vid          = cmd_vid_appid_q.vid;
    regs_sched_cmd.entry.key.appid        = cmd_vid_appid_q.appid;
    regs_sched_cmd.entry.sub_id           = cmd_entry_q.sub_id;
    regs_sched_cmd.sub_id                 = cmd_sub_id_q;
    regs_sched_cmd.config_word.conf_rev   = cmd_conf_rev_q;
    regs_sched_cmd.config_word.sim_mode   = cmd_config_flags_q.sim_mode;
    regs_sched_cmd.config_word.sup_enable = cmd_config_flags_q.sup_enable;
    regs_sched_cmd.clear_state            = cmd_q.clear_state;
  end

  // Track the outstanding command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy_q <= 1'b0;
    end else if (cmd_start) begin
      cmd_busy_q <= 1'b1;
    end else if (rmw_regs_result_valid) begin
      cmd_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_start) begin
      cmd_valid_q <= 1'b1;
    end else if (sched_regs_cmd_taken) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign regs_sched_cmd_valid = cmd_valid_q;

  // Keep only the outputs of the completed command
  always_comb begin
    result_d = '0;
    unique case (cmd_q.opcode)
      4'(CMD_ENTRY_READ), 4'(CMD_STASH_READ): begin
        result_d.table_result.entry = rmw_regs_result.table_result.entry;
      end
      4'(CMD_LOOKUP): begin
        result_d.table_result.hash0 = rmw_regs_result.table_result.hash0;
        result_d.table_result.hash1 = rmw_regs_result.table_result.hash1;
        if (rmw_regs_result.table_result.hit) begin
          result_d.table_result.entry    = rmw_regs_result.table_result.entry;
          result_d.table_result.hit      = 1'b1;
          result_d.table_result.in_stash = rmw_regs_result.table_result.in_stash;
          if (rmw_regs_result.table_result.in_stash) begin
            result_d.table_result.stash_index = rmw_regs_result.table_result.stash_index;
          end else begin
            result_d.table_result.way    = rmw_regs_result.table_result.way;
            result_d.table_result.bucket = rmw_regs_result.table_result.bucket;
            result_d.table_result.slot   = rmw_regs_result.table_result.slot;
          end
        end
      end
      4'(CMD_CONFIG_READ): begin
        result_d.conf_rev   = rmw_regs_result.config_word.conf_rev;
        result_d.sim_mode   = rmw_regs_result.config_word.sim_mode;
        result_d.sup_enable = rmw_regs_result.config_word.sup_enable;
      end
      4'(CMD_STATE_READ): begin
        result_d.state      = rmw_regs_result.state;
        result_d.alarm_flag = rmw_regs_result.alarm_flag;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (rmw_regs_result_valid) begin
      result_q <= result_d;
    end
  end

  // Strobe CTRL and QUEUE_POP from the access alone. No access check can refuse these two
  // registers, and leaving the checks out keeps init_regs_ready off the paths to the unit ports.
  assign regs_units_count_clear = access_write && (access_select_q == SEL_CTRL) && pwdata[0];
  assign regs_queue_pop = access_write && (access_select_q == SEL_QUEUE_POP);

  // Tap overrun counters, a clear wins over an increment
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_overrun
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overrun_count_q[port] <= '0;
      end else if (regs_units_count_clear) begin
        overrun_count_q[port] <= '0;
      end else if (parser_regs_overrun[port]) begin
        overrun_count_q[port] <= overrun_count_q[port] + 1'b1;
      end
    end
  end

  // Interrupt sources
  always_comb begin
    int_set                     = '0;
    int_set[INT_QUEUE_OVERFLOW] = queue_regs_drop;
    int_set[INT_CMD_DONE]       = rmw_regs_result_valid;
    int_set[INT_TAP_OVERRUN]    = |parser_regs_overrun;
  end

  assign int_clear = (write_enable && (access_select_q == SEL_INT_STATUS)) ? pwdata[INT_W-1:0] : '0;

  dmp_regs_irq u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .tod_ns         (tod_ns),
      .head_valid     (queue_regs_head_valid),
      .head_timestamp (queue_regs_head.timestamp),
      .queue_level    (queue_regs_level),
      .queue_threshold(queue_threshold_q),
      .queue_age_limit(queue_age_limit_q),
      .int_enable     (int_enable_q),
      .int_set        (int_set),
      .int_clear      (int_clear),
      .int_status     (int_status),
      .irq            (irq)
  );

  // Build the read words
  always_comb begin
    result_location_word                = '0;
    result_location_word.hit            = result_q.table_result.hit;
    result_location_word.in_stash       = result_q.table_result.in_stash;
    result_location_word.stash_index    = result_q.table_result.stash_index;
    result_location_word.slot           = result_q.table_result.slot;
    result_location_word.way            = result_q.table_result.way;
    result_location_word.bucket         = result_q.table_result.bucket;

    result_hash_word                    = '0;
    result_hash_word.hash0              = result_q.table_result.hash0;
    result_hash_word.hash1              = result_q.table_result.hash1;

    result_entry_word                   = '0;
    result_entry_word.valid             = result_q.table_result.entry.valid;
    result_entry_word.sub_id            = result_q.table_result.entry.sub_id;

    result_vid_appid_word               = '0;
    result_vid_appid_word.vid           = result_q.table_result.entry.key.vid;
    result_vid_appid_word.appid         = result_q.table_result.entry.key.appid;

    result_config_flags_word            = '0;
    result_config_flags_word.sim_mode   = result_q.sim_mode;
    result_config_flags_word.sup_enable = result_q.sup_enable;

    result_state_flags_word             = '0;
    result_state_flags_word.state_valid = result_q.state.state_valid;
    result_state_flags_word.armed       = result_q.state.armed;
    result_state_flags_word.alarm       = result_q.alarm_flag;

    // Head fields read 0 while the queue is empty
    head_info_word                      = '0;
    head_timestamp                      = '0;
    if (queue_regs_head_valid) begin
      head_info_word.valid       = 1'b1;
      head_info_word.source      = queue_regs_head.source;
      head_info_word.record_type = queue_regs_head.record_type;
      head_info_word.sub_id      = queue_regs_head.sub_id;
      head_timestamp             = queue_regs_head.timestamp;
    end
  end

  // Select the read value in the setup phase
  always_comb begin
    read_value = '0;
    unique case (setup_decode.select)
      SEL_ID:                   read_value = BLOCK_ID;
      SEL_STATUS:               read_value = {30'b0, cmd_busy_q, init_regs_ready};
      SEL_INT_STATUS:           read_value = APB_DATA_W'(int_status);
      SEL_INT_ENABLE:           read_value = APB_DATA_W'(int_enable_q);
      SEL_QUEUE_THRESHOLD:      read_value = APB_DATA_W'(queue_threshold_q);
      SEL_QUEUE_AGE_LIMIT:      read_value = queue_age_limit_q;
      SEL_ACTION_0:             read_value = action_q[ACTION_0_REASONS-1:0];
      SEL_ACTION_1:             read_value = APB_DATA_W'(action_q[NUM_REASONS-1:ACTION_0_REASONS]);
      SEL_CMD:                  read_value = cmd_q;
      SEL_CMD_STATUS:           read_value = APB_DATA_W'(cmd_busy_q);
      SEL_CMD_LOCATION:         read_value = cmd_location_q;
      SEL_CMD_SUB_ID:           read_value = APB_DATA_W'(cmd_sub_id_q);
      SEL_CMD_KEY_DA_LO:        read_value = cmd_dst_mac_q[31:0];
      SEL_CMD_KEY_DA_HI:        read_value = APB_DATA_W'(cmd_dst_mac_q[MAC_W-1:32]);
      SEL_CMD_KEY_VID_APPID:    read_value = cmd_vid_appid_q;
      SEL_CMD_ENTRY:            read_value = cmd_entry_q;
      SEL_CMD_CONFREV:          read_value = cmd_conf_rev_q;
      SEL_CMD_CONFIG_FLAGS:     read_value = cmd_config_flags_q;
      SEL_RESULT_KEY_DA_LO:     read_value = result_q.table_result.entry.key.dst_mac[31:0];
      SEL_RESULT_KEY_DA_HI: begin
        read_value = APB_DATA_W'(result_q.table_result.entry.key.dst_mac[MAC_W-1:32]);
      end
      SEL_RESULT_KEY_VID_APPID: read_value = result_vid_appid_word;
      SEL_RESULT_ENTRY:         read_value = result_entry_word;
      SEL_RESULT_LOCATION:      read_value = result_location_word;
      SEL_RESULT_HASH:          read_value = result_hash_word;
      SEL_RESULT_CONFREV:       read_value = result_q.conf_rev;
      SEL_RESULT_CONFIG_FLAGS:  read_value = result_config_flags_word;
      SEL_RESULT_STNUM:         read_value = result_q.state.st_num;
      SEL_RESULT_SQNUM:         read_value = result_q.state.sq_num;
      SEL_RESULT_STATE_FLAGS:   read_value = result_state_flags_word;
      SEL_RESULT_DEADLINE_LO:   read_value = result_q.state.deadline[31:0];
      SEL_RESULT_DEADLINE_HI:   read_value = APB_DATA_W'(result_q.state.deadline[DEADLINE_W-1:32]);
      SEL_QUEUE_LEVEL:          read_value = APB_DATA_W'(queue_regs_level);
      SEL_QUEUE_HEAD_INFO:      read_value = head_info_word;
      SEL_QUEUE_HEAD_TS_LO:     read_value = head_timestamp[31:0];
      SEL_QUEUE_HEAD_TS_HI:     read_value = head_timestamp[TOD_W-1:32];
      SEL_QUEUE_DROP_COUNT:     read_value = queue_regs_drop_count;
      SEL_REASON_COUNT:         read_value = verdict_regs_reason_count[setup_decode.index];
      SEL_PORT_VERDICT_COUNT: begin
        read_value = verdict_regs_port_count[setup_decode.index[PORT_W-1:0]];
      end
      SEL_PORT_OVERRUN_COUNT:   read_value = overrun_count_q[setup_decode.index[PORT_W-1:0]];
      default:                  read_value = '0;
    endcase
  end

  // Inputs the block does not need
  assign unused_inputs = ^{
      pprot,
      queue_regs_head.reserved,
      rmw_regs_result.opcode,
      rmw_regs_result.config_word.reserved
  };

endmodule
