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
    output logic                                    sup_rmw_flag_s6,
    input  logic                                    rmw_sup_update_valid_s7,
    input  dmp_sup_update_t                         rmw_sup_update_s7,
    output logic            [RECORDS_PER_CYCLE-1:0] sup_queue_valid,
    output dmp_record_t     [RECORDS_PER_CYCLE-1:0] sup_queue_record
);

  localparam int unsigned DEADLINE_ADDR_W = $clog2(SUBSCRIPTIONS);
  localparam logic [DEADLINE_W-1:0] GRACE = DEADLINE_W'(GRACE_UNITS);

  // Supervision write of a token past S8
  typedef struct packed {
    logic             valid;
    logic             flag_clear;
    logic             write_deadline;
    dmp_deadline_t    deadline_word;
    logic [SUB_W-1:0] sub_id;
  } sup_write_t;

  // Initialization pass, registered at the unit edge
  logic                                init_active_q;
  logic          [DEADLINE_ADDR_W-1:0] init_address_q;

  // Token updates and the time of their S5 cycle
  sup_write_t                          write_s8;
  sup_write_t                          write_s9;
  logic                                write_valid_s10;
  logic          [          SUB_W-1:0] write_sub_id_s10;
  logic                                token_alarm_s8;
  logic                                token_clear_s8;
  logic          [          TOD_W-1:0] tod_s6;
  logic          [          TOD_W-1:0] tod_s7;
  logic          [          TOD_W-1:0] tod_s8;

  // Deadline array
  logic                                deadline_write_enable;
  logic          [DEADLINE_ADDR_W-1:0] deadline_write_address;
  dmp_deadline_t                       deadline_write_word;
  dmp_deadline_t                       deadline_read_word;

  // Sweeper pipeline
  logic          [          SUB_W-1:0] sweep_index_q;
  logic                                sweep_valid_sw1;
  logic          [          SUB_W-1:0] sweep_index_sw1;
  logic                                sweep_forward_sw1;
  dmp_deadline_t                       sweep_forward_word_sw1;
  logic                                sweep_valid_sw2;
  logic          [          SUB_W-1:0] sweep_index_sw2;
  dmp_deadline_t                       sweep_read_word_sw2;
  logic                                sweep_forward_sw2;
  dmp_deadline_t                       sweep_forward_word_sw2;
  dmp_deadline_t                       sweep_word_sw2;
  logic                                sweep_flag_sw2;
  logic          [     DEADLINE_W-1:0] sweep_overdue_sw2;
  logic                                sweep_raise_sw2;
  logic                                sweep_raise_sw3;
  logic          [          SUB_W-1:0] sweep_index_sw3;
  logic                                sweep_enable_sw3;
  logic                                sweep_cancel_sw3;
  logic                                sweep_raise_sw4;
  logic          [          SUB_W-1:0] sweep_index_sw4;
  logic                                sweep_enable_sw4;
  logic                                sweep_cancel_sw4;
  logic                                sweep_confirm_sw4;
  logic                                sweep_record_q;
  logic          [          SUB_W-1:0] sweep_sub_q;

  // Alarm flags
  logic          [  SUBSCRIPTIONS-1:0] alarm_flag_q;
  logic                                lookup_valid_s5;
  logic          [          SUB_W-1:0] lookup_sub_id_s5;
  logic                                lookup_flag_s5;
  logic                                lookup_flag_s6;

  logic                                unused_bits;

  // Register the initialization pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q  <= 1'b0;
      init_address_q <= '0;
    end else begin
      init_active_q  <= init_units_active;
      init_address_q <= DEADLINE_ADDR_W'(init_units_index);
    end
  end

  // Register the update of each token and keep the two before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s8         <= '0;
      write_s9         <= '0;
      write_valid_s10  <= 1'b0;
      write_sub_id_s10 <= '0;
      token_alarm_s8   <= 1'b0;
      token_clear_s8   <= 1'b0;
    end else begin
      write_s8.valid <= rmw_sup_update_valid_s7
          && (rmw_sup_update_s7.write_deadline || rmw_sup_update_s7.flag_clear);
      write_s8.flag_clear <= rmw_sup_update_valid_s7 && rmw_sup_update_s7.flag_clear;
      write_s8.write_deadline <= rmw_sup_update_valid_s7 && rmw_sup_update_s7.write_deadline;
      write_s8.deadline_word <= rmw_sup_update_s7.deadline_word;
      write_s8.sub_id <= rmw_sup_update_s7.sub_id;
      write_s9 <= write_s8;
      write_valid_s10 <= write_s9.valid;
      write_sub_id_s10 <= write_s9.sub_id;
      token_alarm_s8 <= rmw_sup_update_valid_s7 && rmw_sup_update_s7.record_alarm;
      token_clear_s8 <= rmw_sup_update_valid_s7 && rmw_sup_update_s7.record_clear;
    end
  end

  // Delay the time of day to the S5 cycle of the token in S8
  always_ff @(posedge clk) begin
    tod_s6 <= tod_ns;
    tod_s7 <= tod_s6;
    tod_s8 <= tod_s7;
  end

  // Write deadlines from S8, zeros during initialization
  always_comb begin
    if (init_active_q) begin
      deadline_write_enable  = 1'b1;
      deadline_write_address = init_address_q;
      deadline_write_word    = '0;
    end else begin
      deadline_write_enable  = write_s8.write_deadline;
      deadline_write_address = DEADLINE_ADDR_W'(write_s8.sub_id);
      deadline_write_word    = write_s8.deadline_word;
    end
  end

  dmp_ram_2p #(
      .DEPTH(SUBSCRIPTIONS),
      .WIDTH(DEADLINE_WORD_W)
  ) u_deadline_ram (
      .clk          (clk),
      .write_enable (deadline_write_enable),
      .write_address(deadline_write_address),
      .write_data   (deadline_write_word),
      .write_mask   ({DEADLINE_WORD_W{1'b1}}),
      .read_enable  (init_sup_ready),
      .read_address (DEADLINE_ADDR_W'(sweep_index_q)),
      .read_data    (deadline_read_word)
  );

  // Forward the deadline writes the sweeper read missed. The token in S8 writes
  // after the read and the one in S9 on the read edge, which corrupts the word.
  always_comb begin
    sweep_forward_sw1 = 1'b1;
    if (write_s8.write_deadline && (write_s8.sub_id == sweep_index_sw1)) begin
      sweep_forward_word_sw1 = write_s8.deadline_word;
    end else if (write_s9.write_deadline && (write_s9.sub_id == sweep_index_sw1)) begin
      sweep_forward_word_sw1 = write_s9.deadline_word;
    end else begin
      sweep_forward_sw1 = 1'b0;
      sweep_forward_word_sw1 = write_s9.deadline_word;
    end
  end

  // Sweep one subscription per cycle from ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q     <= '0;
      sweep_valid_sw1   <= 1'b0;
      sweep_index_sw1   <= '0;
      sweep_valid_sw2   <= 1'b0;
      sweep_index_sw2   <= '0;
      sweep_forward_sw2 <= 1'b0;
      sweep_flag_sw2    <= 1'b0;
      sweep_raise_sw3   <= 1'b0;
      sweep_index_sw3   <= '0;
      sweep_enable_sw3  <= 1'b0;
      sweep_raise_sw4   <= 1'b0;
      sweep_index_sw4   <= '0;
      sweep_enable_sw4  <= 1'b0;
      sweep_record_q    <= 1'b0;
      sweep_sub_q       <= '0;
    end else begin
      if (init_sup_ready) begin
        if (sweep_index_q == SUB_W'(SUBSCRIPTIONS - 1)) begin
          sweep_index_q <= '0;
        end else begin
          sweep_index_q <= sweep_index_q + 1'b1;
        end
      end
      sweep_valid_sw1 <= init_sup_ready;
      sweep_index_sw1 <= sweep_index_q;
      sweep_valid_sw2 <= sweep_valid_sw1;
      sweep_index_sw2 <= sweep_index_sw1;
      sweep_forward_sw2 <= sweep_forward_sw1;
      sweep_flag_sw2 <= alarm_flag_q[sweep_index_sw1]
          && !(write_s8.valid && (write_s8.sub_id == sweep_index_sw1));
      sweep_raise_sw3 <= sweep_raise_sw2;
      sweep_index_sw3 <= sweep_index_sw2;
      sweep_enable_sw3 <= sweep_word_sw2.sup_enable;
      sweep_raise_sw4 <= sweep_raise_sw3;
      sweep_index_sw4 <= sweep_index_sw3;
      sweep_enable_sw4 <= sweep_enable_sw3;
      sweep_record_q <= sweep_confirm_sw4 && sweep_enable_sw4;
      sweep_sub_q <= sweep_index_sw4;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_sw1) begin
      sweep_read_word_sw2    <= deadline_read_word;
      sweep_forward_word_sw2 <= sweep_forward_word_sw1;
    end
  end

  assign sweep_word_sw2 = sweep_forward_sw2 ? sweep_forward_word_sw2 : sweep_read_word_sw2;

  // Raise when lapsed past the grace, as seen in the compare cycle
  assign sweep_overdue_sw2 = tod_ns[DEADLINE_SHIFT+:DEADLINE_W] - sweep_word_sw2.deadline - GRACE;
  assign sweep_raise_sw2 = sweep_valid_sw2 && sweep_word_sw2.armed && !sweep_flag_sw2
      && !sweep_overdue_sw2[DEADLINE_W-1];

  // Cancel when a token that was at S5 in one of the three cycles before the
  // compare wrote the entry. Two of them are known one cycle after the compare.
  assign sweep_cancel_sw3 = (write_s8.valid && (write_s8.sub_id == sweep_index_sw3))
      || (write_s9.valid && (write_s9.sub_id == sweep_index_sw3));
  assign sweep_cancel_sw4 = (write_s8.valid && (write_s8.sub_id == sweep_index_sw4))
      || (write_s9.valid && (write_s9.sub_id == sweep_index_sw4))
      || (write_valid_s10 && (write_sub_id_s10 == sweep_index_sw4));
  assign sweep_confirm_sw4 = sweep_raise_sw4 && !sweep_cancel_sw4;

  // Set flags from the sweeper and clear them from the token in S8
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_flag_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBSCRIPTIONS; sub++) begin
        if (sweep_confirm_sw4 && (sweep_index_sw4 == SUB_W'(sub))) begin
          alarm_flag_q[sub] <= 1'b1;
        end else if (write_s8.flag_clear && (write_s8.sub_id == SUB_W'(sub))) begin
          alarm_flag_q[sub] <= 1'b0;
        end
      end
    end
  end

  // Register the lookup at the unit edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s5  <= 1'b0;
      lookup_sub_id_s5 <= '0;
    end else begin
      lookup_valid_s5 <= rmw_sup_lookup_valid_s4;
      if (rmw_sup_lookup_valid_s4) begin
        lookup_sub_id_s5 <= rmw_sup_lookup_sub_id_s4;
      end
    end
  end

  // Add the three sweeper decisions the flops do not hold yet, each minus the
  // cancels known so far. Writes of the tokens at S5 in the three cycles before
  // are left out, because the state stage ignores the flag after them.
  always_comb begin
    lookup_flag_s5 = alarm_flag_q[lookup_sub_id_s5];
    if (sweep_confirm_sw4 && (sweep_index_sw4 == lookup_sub_id_s5)) begin
      lookup_flag_s5 = 1'b1;
    end
    if (sweep_raise_sw3 && !sweep_cancel_sw3 && (sweep_index_sw3 == lookup_sub_id_s5)) begin
      lookup_flag_s5 = 1'b1;
    end
    if (sweep_raise_sw2 && (sweep_index_sw2 == lookup_sub_id_s5)) begin
      lookup_flag_s5 = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_flag_s6 <= 1'b0;
    end else begin
      lookup_flag_s6 <= lookup_valid_s5 && lookup_flag_s5;
    end
  end

  assign sup_rmw_flag_s6 = lookup_flag_s6;

  // Records of one cycle, in queue order
  always_comb begin
    sup_queue_valid = '0;
    sup_queue_record = '0;
    sup_queue_valid[RECORD_SWEEPER_ALARM] = sweep_record_q;
    sup_queue_record[RECORD_SWEEPER_ALARM].timestamp = tod_s8;
    sup_queue_record[RECORD_SWEEPER_ALARM].record_type = RECORD_ALARM;
    sup_queue_record[RECORD_SWEEPER_ALARM].source = SOURCE_SWEEPER;
    sup_queue_record[RECORD_SWEEPER_ALARM].sub_id = sweep_sub_q;
    sup_queue_valid[RECORD_TOKEN_ALARM] = token_alarm_s8;
    sup_queue_record[RECORD_TOKEN_ALARM].timestamp = tod_s8;
    sup_queue_record[RECORD_TOKEN_ALARM].record_type = RECORD_ALARM;
    sup_queue_record[RECORD_TOKEN_ALARM].source = SOURCE_FRAME;
    sup_queue_record[RECORD_TOKEN_ALARM].sub_id = write_s8.sub_id;
    sup_queue_valid[RECORD_TOKEN_CLEAR] = token_clear_s8;
    sup_queue_record[RECORD_TOKEN_CLEAR].timestamp = tod_s8;
    sup_queue_record[RECORD_TOKEN_CLEAR].record_type = RECORD_CLEAR;
    sup_queue_record[RECORD_TOKEN_CLEAR].source = SOURCE_FRAME;
    sup_queue_record[RECORD_TOKEN_CLEAR].sub_id = write_s8.sub_id;
  end

  assign unused_bits = ^{init_units_index, write_s9.flag_clear};

endmodule
