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

  localparam int unsigned DEADLINE_ADDR_W = $clog2(SUBSCRIPTIONS);
  localparam logic [DEADLINE_W-1:0] GRACE = DEADLINE_W'(GRACE_UNITS);

  // Supervision write of a token past S5
  typedef struct packed {
    logic             valid;
    logic             flag_clear;
    logic [SUB_W-1:0] sub_id;
  } sup_write_t;

  // Update register
  logic                                  update_valid_s6;
  dmp_sup_update_t                       update_s6;
  sup_write_t                            write_s6;
  sup_write_t                            write_s7;
  logic                                  write_valid_s8;
  logic            [          SUB_W-1:0] write_sub_id_s8;
  logic            [          TOD_W-1:0] tod_q;

  // Deadline array
  logic                                  deadline_write_enable;
  logic            [DEADLINE_ADDR_W-1:0] deadline_write_address;
  dmp_deadline_t                         deadline_write_word;
  dmp_deadline_t                         deadline_read_word;

  // Sweeper pipeline
  logic            [          SUB_W-1:0] sweep_index_q;
  logic                                  sweep_valid_sw1;
  logic            [          SUB_W-1:0] sweep_index_sw1;
  logic                                  sweep_valid_sw2;
  logic            [          SUB_W-1:0] sweep_index_sw2;
  dmp_deadline_t                         sweep_word_sw2;
  logic                                  sweep_flag_sw2;
  logic            [     DEADLINE_W-1:0] sweep_overdue_sw2;
  logic                                  sweep_cancel_sw2;
  logic                                  sweep_raise_sw2;
  logic                                  sweep_raise_q;
  logic                                  sweep_record_q;
  logic            [          SUB_W-1:0] sweep_sub_q;

  // Alarm flags
  logic            [  SUBSCRIPTIONS-1:0] alarm_flag_q;
  logic                                  lookup_valid_s5;
  logic            [          SUB_W-1:0] lookup_sub_id_s5;
  logic                                  lookup_flag_s5;

  // Capture the S5 update and the time of the S5 cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_s6 <= 1'b0;
      write_s7        <= '0;
      write_valid_s8  <= 1'b0;
      write_sub_id_s8 <= '0;
    end else begin
      update_valid_s6 <= rmw_sup_update_valid_s5;
      write_s7        <= write_s6;
      write_valid_s8  <= write_s7.valid;
      write_sub_id_s8 <= write_s7.sub_id;
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_sup_update_valid_s5) begin
      update_s6 <= rmw_sup_update_s5;
    end
    tod_q <= tod_ns;
  end

  assign write_s6.valid = update_valid_s6 && (update_s6.write_deadline || update_s6.flag_clear);
  assign write_s6.flag_clear = update_valid_s6 && update_s6.flag_clear;
  assign write_s6.sub_id = update_s6.sub_id;

  // Write deadlines from S6, zeros during initialization
  always_comb begin
    if (init_units_active) begin
      deadline_write_enable  = 1'b1;
      deadline_write_address = DEADLINE_ADDR_W'(init_units_index);
      deadline_write_word    = '0;
    end else begin
      deadline_write_enable  = update_valid_s6 && update_s6.write_deadline;
      deadline_write_address = DEADLINE_ADDR_W'(update_s6.sub_id);
      deadline_write_word    = update_s6.deadline_word;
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

  // Sweep one subscription per cycle from ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q   <= '0;
      sweep_valid_sw1 <= 1'b0;
      sweep_index_sw1 <= '0;
      sweep_valid_sw2 <= 1'b0;
      sweep_index_sw2 <= '0;
      sweep_flag_sw2  <= 1'b0;
      sweep_raise_q   <= 1'b0;
      sweep_record_q  <= 1'b0;
      sweep_sub_q     <= '0;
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
      sweep_flag_sw2  <= alarm_flag_q[sweep_index_sw1];
      sweep_raise_q   <= sweep_raise_sw2;
      sweep_record_q  <= sweep_raise_sw2 && sweep_word_sw2.sup_enable;
      sweep_sub_q     <= sweep_index_sw2;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_sw1) begin
      sweep_word_sw2 <= deadline_read_word;
    end
  end

  // Raise when lapsed past the grace, unless a token wrote the entry after the read
  assign sweep_overdue_sw2 = tod_ns[DEADLINE_SHIFT+:DEADLINE_W] - sweep_word_sw2.deadline - GRACE;
  assign sweep_cancel_sw2 = (write_s6.valid && (write_s6.sub_id == sweep_index_sw2))
      || (write_s7.valid && (write_s7.sub_id == sweep_index_sw2))
      || (write_valid_s8 && (write_sub_id_s8 == sweep_index_sw2));
  assign sweep_raise_sw2 = sweep_valid_sw2 && sweep_word_sw2.armed && !sweep_flag_sw2
      && !sweep_overdue_sw2[DEADLINE_W-1] && !sweep_cancel_sw2;

  // Set flags from the sweeper and clear them one cycle after S5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_flag_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBSCRIPTIONS; sub++) begin
        if (sweep_raise_sw2 && (sweep_index_sw2 == SUB_W'(sub))) begin
          alarm_flag_q[sub] <= 1'b1;
        end else if (write_s6.flag_clear && (write_s6.sub_id == SUB_W'(sub))) begin
          alarm_flag_q[sub] <= 1'b0;
        end
      end
    end
  end

  // Read the flag at S4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s5  <= 1'b0;
      lookup_sub_id_s5 <= '0;
      lookup_flag_s5   <= 1'b0;
    end else begin
      lookup_valid_s5 <= rmw_sup_lookup_valid_s4;
      if (rmw_sup_lookup_valid_s4) begin
        lookup_sub_id_s5 <= rmw_sup_lookup_sub_id_s4;
        lookup_flag_s5   <= alarm_flag_q[rmw_sup_lookup_sub_id_s4];
      end
    end
  end

  // Patch the S4 read with the changes the flops have not taken yet
  always_comb begin
    logic flag;
    flag = lookup_flag_s5;
    if (write_s7.flag_clear && (write_s7.sub_id == lookup_sub_id_s5)) begin
      flag = 1'b0;
    end
    if (sweep_raise_q && (sweep_sub_q == lookup_sub_id_s5)) begin
      flag = 1'b1;
    end
    if (write_s6.flag_clear && (write_s6.sub_id == lookup_sub_id_s5)) begin
      flag = 1'b0;
    end
    if (sweep_raise_sw2 && (sweep_index_sw2 == lookup_sub_id_s5)) begin
      flag = 1'b1;
    end
    sup_rmw_flag_s5 = lookup_valid_s5 && flag;
  end

  // Records of one cycle, in queue order
  always_comb begin
    sup_queue_valid = '0;
    sup_queue_record = '0;
    sup_queue_valid[RECORD_SWEEPER_ALARM] = sweep_record_q;
    sup_queue_record[RECORD_SWEEPER_ALARM].timestamp = tod_q;
    sup_queue_record[RECORD_SWEEPER_ALARM].record_type = RECORD_ALARM;
    sup_queue_record[RECORD_SWEEPER_ALARM].source = SOURCE_SWEEPER;
    sup_queue_record[RECORD_SWEEPER_ALARM].sub_id = sweep_sub_q;
    sup_queue_valid[RECORD_TOKEN_ALARM] = update_valid_s6 && update_s6.record_alarm;
    sup_queue_record[RECORD_TOKEN_ALARM].timestamp = tod_q;
    sup_queue_record[RECORD_TOKEN_ALARM].record_type = RECORD_ALARM;
    sup_queue_record[RECORD_TOKEN_ALARM].source = SOURCE_FRAME;
    sup_queue_record[RECORD_TOKEN_ALARM].sub_id = update_s6.sub_id;
    sup_queue_valid[RECORD_TOKEN_CLEAR] = update_valid_s6 && update_s6.record_clear;
    sup_queue_record[RECORD_TOKEN_CLEAR].timestamp = tod_q;
    sup_queue_record[RECORD_TOKEN_CLEAR].record_type = RECORD_CLEAR;
    sup_queue_record[RECORD_TOKEN_CLEAR].source = SOURCE_FRAME;
    sup_queue_record[RECORD_TOKEN_CLEAR].sub_id = update_s6.sub_id;
  end

endmodule
